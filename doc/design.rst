Swellendam-LPM microarchitecture
================================

This document describes how the block is built inside: the units, the
records that pass between them, their pipeline stages and the cycle budgets
that they share. What is seen at the ports is specified in the
Swellendam-LPM interface specification.

Overview
--------

A lookup enters its tenant's ingress queue in admission, takes a context,
and is stamped with the tenant's active configuration bank. The hash unit
computes the filter word and three bit positions of every active slot, and
the Bloom unit reads one word from every bank and forms the candidate vector.
Priority select splits the candidates into rounds and hands each round to the
probe scheduler, which grants bucket reads under deficit round robin at
15/16 of the R channel's beat rate. That is 15 reads in 16 cycles in the
large build and 15 in 32 cycles in the small build, where a bucket takes two
beats.
The read tracker receives the buckets, compares them against the stored
masked key and reports one final outcome per requested candidate.
Priority select decides the lookup and completion sends the result in tenant
order once the tenant has a credit.

.. code-block:: text

   lookup ──► admission ──► hash ──► bloom ──► prio_select ──► probe_sched ──► AR
                  ▲  │                            ▲   │  ▲          ▲
       releases ──┘  └──► completion ◄── decision ┘   │  │ issue    │ overflow hops
                            │                         │  └──────────┤
   result ◄─────────────────┘            outcome ◄── read_tracker ◄─┴──── R

The update engine takes the command stream (ADD, DELETE, FILTER_WRITE and
EPOCH_SWITCH). It reads buckets through the probe scheduler, where it is one
more DRR participant, and writes them on the AXI write channels. Once a
command's writes are answered, it hands the command's filter word to the
Bloom unit in command order within the tenant, and it sends the responses
in command order.

The register file holds both configuration banks of every tenant and the H3
matrix, switches a tenant's active bank when the update engine asks, and
keeps per-tenant counters of lookups, reads, false-positive reads, admission
stalls and credit stalls from events that the lookup units send it.

.. code-block:: text

   update command ──► update ◄─► AW, W, B
   update response ◄──┘ ▲ │
   read_tracker ────────┘ ├──► probe_sched (bucket reads)
                          ├──► bloom (filter words)
                          └──► regs (epoch switches)

   APB ◄─► regs ──► configuration of every unit
            ▲
            └── statistics events of the lookup units

Every unit takes the build record ``Cfg`` from ``swl_lpm_pkg``. Records
between units are packed structs of that package, sized for the large build;
in the small build the upper bits of identifiers are zero.

Inter-unit contracts
--------------------

Admitted lookup (``adm_valid``, ``lookup_t``)
   Admission broadcasts each admitted lookup for one cycle. The hash unit
   starts on it, completion appends the context to the tenant's order list and
   stores the tag, the probe scheduler writes the key into its key store
   at the context's address, and the update engine's fence records the
   tenant. Tenant, family and bank reach the scheduler with each round.
   There is no backpressure.

Bubble requests (``hold_req``)
   The front pipeline never stalls. A unit that needs a cycle without a
   lookup at its stage (Bloom for a filter write, priority select for a
   further round) pulses its ``hold_req`` bit once per cycle wanted.
   Admission keeps a count of requested bubbles, admits nothing while the
   count is non-zero and takes one off for every cycle without an admission.
   Any empty cycle pays a bubble, whatever its cause. A unit takes the first
   empty cycle that reaches it, so one bubble can serve a filter write and
   then a round request as it passes. A unit that keeps ``hold_req`` high
   stops admission from the next cycle on for as long as it does, which is
   the hold path that priority select uses while ``round_ready`` is low.

Hashed lookup (``hashed_t``)
   One ``filter_probe_t`` per slot: valid (slot valid and lookup enabled),
   the absolute word address in the bank and three bit positions.

Candidates (``cand_t``)
   ``cand[j]`` is set when slot ``j`` is valid and all three bits are set in
   the word read from bank ``j``. Bit 0 is the longest length. A lookup of a
   disabled tenant arrives with ``enabled`` low and no candidate.

Rounds (``round_req_t``)
   A set of slots of one context whose primaries are to be read. The
   scheduler issues every slot of every accepted round exactly once, the
   lowest slot index first, and keeps the rounds of one tenant in acceptance
   order. ``round_ready`` may stay low for any length of time. Priority
   select then keeps further rounds in a queue with room for one per
   context, and it holds admission through the hold path before its queue
   of 16 first rounds can fill, so no round is lost. The scheduler holds
   ``round_ready`` high after reset, so at the top level rounds wait only
   for a bubble.

Issues (``issue_t``)
   One per lookup AR, primary or overflow, in the cycle the AR handshake
   completes. Update reads are not reported.

Slot table (``slot_wr``)
   The scheduler takes the tracker's free slot (``slot_take``) and writes the
   slot entry no later than the cycle of the AR handshake of a primary or
   update read. The ARID is the slot. An overflow hop reuses its slot, so it
   takes none and writes nothing.

Overflow hops (``overflow_req_t``)
   The tracker requests the hop of a primary that found no match and whose
   header holds an overflow pointer inside the tenant's window. The scheduler
   always takes it. Its storage is indexed by slot, so it cannot overflow.

Outcomes (``outcome_t``)
   Exactly one final outcome per requested candidate: HIT with the entry's
   length and next hop, MISS, or ERROR (read error response on any beat of
   the primary or overflow read, or an overflow pointer outside the window).
   A primary that hops reports nothing until its overflow read returns. The
   slot is freed in the cycle of the final outcome. Outcomes are reported
   whether or not the lookup is already decided.

Decisions (``decision_t``)
   One per admitted lookup. Status is HIT, ERROR, or DEFAULT meaning no
   match. Completion turns DEFAULT into MISS when the lookup's bank has no
   default route. Length and next hop are those of the hit, otherwise zero.

Sent (``sent_valid``, ``sent_ctx``)
   Pulsed in the cycle of the result handshake.

Listed tenants (``listed``)
   Completion sends one registered bit per tenant, high while the tenant's
   order list holds a lookup. A lookup broadcast in cycle 1 is listed from
   cycle 3 until the cycle after its result is picked from the list.
   Admission uses the bits for its early turns.

Releases (``release_valid[1:0]``)
   Priority select releases a context when its result has been sent and
   every requested candidate has its final outcome. Two releases can happen
   in one cycle, one found from the sent pulse and one from an outcome. They
   never name the same context, and every admitted context is released
   exactly once.

Update reads (``upd_rd``, ``update_read_t``)
   The update engine offers a bucket read with its update context, tenant
   and bucket index, at most one per cycle, and holds it until
   ``upd_rd_ready``. The scheduler queues it in two entries, serves it as
   the update participant of the deficit round robin with weight
   ``UPDATE_WEIGHT``, and reads the bucket at byte address index x 64 with
   a tracker slot as ARID. Update reads make no issue report, so they count
   in no tenant's statistics.

Update data (``upd_data``, ``update_data_t``)
   The read tracker returns the whole bucket with the update context for
   every update read, once its last beat has arrived, three cycles after
   that beat. The error flag is set when any beat had an error response.
   The tracker never follows the overflow pointer of an update read, and
   the engine has no backpressure on this path.

Filter writes (``fw``, ``filter_write_t``)
   Bank, word and the whole 64-bit word, held until ``fw_ready``. The Bloom
   unit takes one write while its pending register is free, pulses
   ``hold_req`` once and writes the word in a cycle without a lookup at its
   RAM stage. A lookup whose filter read comes after that cycle sees the new
   word. The engine sends a command's word only after the command's last
   write response and after every earlier command of the same tenant has
   passed its filter step.

Lookups seen by the fence (``adm_valid``, ``decision_valid``)
   The update engine watches the admitted-lookup broadcast and the
   decisions without backpressure. It uses the context and tenant of each
   admission and the context of each decision, and it relies on exactly one
   decision per admitted context, never in the cycle of that context's
   admission. It also takes from ``adm_valid`` the empty admission cycle
   that follows a filter write.

Epoch switches (``epoch_req``, ``epoch_rsp``)
   The update engine raises ``epoch_req_valid`` with a tenant and holds both
   until the register file answers with a one-cycle ``epoch_rsp_valid``
   pulse and a status of ``UpdOk``, ``UpdErrDrainBusy`` or
   ``UpdErrConfig``. One request is outstanding at a time. An accepted
   switch inverts ``ACTIVE_BANK`` at the end of the cycle before the
   response, and that cycle is never the first access cycle of an APB
   access, nor a cycle of an enabling ``TENANT_CTRL`` write.

Commands in flight (``cmd_in_flight``)
   The update engine sends one registered bit per tenant, set from the
   cycle after a command's handshake to the cycle after its response
   handshake. The register file refuses that tenant's window writes while
   the bit is set and counts its window as held.

Update errors (``update_err``, ``err_event_t``)
   One pulse with the tenant, one cycle after a command with an error status
   leaves the retirement queue. The register file sets
   ``ERR_STATUS.UPDATE`` from it.

Statistics events (``stat_event_t``, stall vectors)
   Admission sends one lookup event per admitted lookup and the scheduler
   one read event per lookup AR handshake, each with a count of 1. The read
   tracker sends a false-positive event for each candidate that resolves as
   MISS, with a count of 2 when an overflow read followed the primary.
   Admission and completion raise a tenant's stall bit in every cycle in
   which that tenant stalls. There is no backpressure. An event shows in a counter read whose first
   access cycle comes two or more cycles after the event.

Latency budget
--------------

The fixed path with no queueing, counted in clock cycles:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - lookup handshake
     - ``adm_valid``
     - 1
   * - ``adm_valid``
     - ``hashed_valid``
     - 3
   * - ``hashed_valid``
     - ``cand_valid``
     - 2
   * - ``cand_valid``
     - ``round_valid``
     - 1
   * - ``round_valid`` accepted
     - ARVALID
     - 3
   * - last R beat
     - ``outcome_valid``
     - 3
   * - ``outcome_valid``
     - ``decision_valid``
     - 2
   * - ``decision_valid``
     - result TVALID
     - 2

This gives 10 cycles from request to AR and 7 from the last needed R beat to
the result, 17 in all. A lookup that needs ``n`` reads is issued at one read
a cycle at best, since the AR channel takes one address a cycle, so its last
read leaves ``n - 1`` cycles after its first. Its own time is therefore at
least ``16 + n`` cycles when the last read issued is also the last to
return, and the target of 24 holds with no wait for every lookup of up to
eight needed reads. The round leaves one cycle after ``cand_valid`` when the
budget of the lookup's tenant and bank is at least ``NB``, which the target
assumes. With a smaller budget, and behind such a lookup without a gap, it
takes two (see Priority select).

Three stages of the path wait on nothing when the lookup's tenant is idle,
and we skip them in that case:

- Admission takes a request straight from the port into the broadcast
  register when its tenant's queue is empty and it would be the early pick
  of that cycle (see Admission). Otherwise it enters the queue, is marked
  and is picked from there one cycle later.
- The scheduler grants the first read of a round that finds its tenant
  back from idle (see Early service) in the cycle the round arrives, and
  queues only the rest of the round. The grant needs a free AR queue entry,
  a tracker slot, the early grant budget and a deficit above the borrowing
  floor, and it goes ahead of every other participant served early.
- Completion moves a head that is picked in the cycle after its decision
  from the result being formed straight into the output register, without
  the read stage. It may pass results of other tenants that wait in the
  read stage or the spare FIFO, since only one tenant's results are
  ordered, but never one of its own tenant.

In the small build a bucket takes two beats, so eight reads back to back
need 16 beats of grant budget in eight cycles, of which the budget earns at
least seven. The reserve therefore holds ``7 + beats_per_bucket`` beats (8
large, 9 small), and the normal budget banks one beat (see Deficit round
robin).

A tenant under its share has nothing queued when its lookup arrives, so each
arbiter on the path treats it as back from idle and serves it ahead of its
round robin. For admission the tenant must also have no lookup left in
completion's order list, which is the case once its previous result has been
picked for sending. The other tenants are backlogged. Completion treats a
backlogged tenant that way only when its queue has just run empty, and
admission only when every result of the tenant has also left the order list.
The scheduler never does, since the tenant's ingress queue still holds
lookups when its list runs empty. The waits of such a lookup, with the
bounds that hold while it is the only tenant back from idle, are:

.. list-table::
   :header-rows: 1

   * - place
     - wait
     - bound
   * - admission
     - one admission of another tenant, when the previous admission was an
       early one (see Admission), and the queue's cycle that the bypass
       would have saved
     - 2 cycles
   * - owed bubbles
     - one cycle for each filter write and further round owed when the lookup
       reaches the head of its queue
     - none without updates and with a budget of at least ``NB``
   * - deficit round robin
     - ``beats_per_bucket`` cycles for each other participant served early
       at the same time (see Deficit round robin), and one cycle when the
       first read is not granted on arrival
     - none, or one read of the update engine when it is back from idle
   * - grant budget
     - none while the reserve holds the reads
     - none for up to eight reads with a full reserve
   * - AR queue
     - one cycle for each cycle with ARREADY low, at most three reads ahead
     - none while ARREADY is high
   * - result output
     - one result of another tenant, when the previous pick was an early one
       (see Completion), and the read stage that a later pick passes
     - 2 cycles

A lookup with one needed read therefore finishes 17 cycles after the memory
has answered, and 21 at worst while no other participant is served early.
In the large build a lookup of eight reads issued back to back finishes
within 24 when it waits nowhere, and beyond eight reads the spread alone
takes it over the target, by ``n - 8`` cycles or more when its last read is
also the last to return. In the small build the ``2n`` beats of ``n`` reads
also queue on the R channel, so a lookup of five or more reads misses 24
cycles even with an empty pipeline. A key that is a candidate at every length of its family, for
example, needs a read per valid slot, up to 32 in the large build.

With every other tenant backlogged and the latency target measured
against the latency that the memory drew, a lookup of a tenant under its
share misses 24 cycles of its own time in both builds (``perf_latency``).
Most of that is the wait of a needed read for the R channel once the memory
has it ready, behind the other tenants' reads. The grant budget keeps the
channel loaded at 15/16 for the throughput target, and the order in which
the memory returns ready reads sets how long a read waits, so the block puts
no bound on that wait. A lookup of several rounds also spends about 9 cycles
of its own between a round's last beat and the next round's AR. The fixed path
itself never exceeded 10 and 7 cycles. With an empty pipeline and every read
of the same latency returned in order, a lookup of ``n`` reads takes
``16 + n`` cycles in the large build, 24 with eight reads and 48 with 32.
In the small build it takes ``15 + 2n``, 31 with eight reads and 47 with
16, because the reads' beats wait for the R channel one after another.
The ``latency`` test takes the time from each read's AR to its last beat
as the memory's, which leaves out that wait, and its lookups took 48 and
36 cycles by that measure.

Deficit round robin
-------------------

The scheduler arbitrates read beats between the ``T`` tenants and the update
engine. Each participant has a deficit, a signed count of beats. Its quantum
is its weight (a weight of zero counts as one) and each read costs
``beats_per_bucket``. The arbiter sees four states of each participant,
each registered:

.. list-table::
   :header-rows: 1

   * - state
     - tenant
     - update engine
   * - waiting
     - a lookup waits in its ingress queue (from admission)
     - never
   * - active
     - waiting, or a context is held (from admission)
     - a command is between its handshake and its response
   * - backlogged
     - a hop or primary is queued in the scheduler
     - a read is queued in the scheduler
   * - eligible
     - backlogged, with a free AR queue entry and, for a primary, a
       tracker slot
     - the same, always with a slot

Grants go to the eligible participants whose deficit covers a read, one
read each, and the participant with the most credit goes first. Credit is
sorted into bands by its top set bit (band 7 holds 128 to 255 beats, for
example), and the rotation runs within the highest band that holds an
eligible participant, starting after the participant granted last. When
none of them has credit left, a round starts: every active participant
gains its quantum, and the grant of that cycle goes to the first eligible
participant that the new credit covers. Rounds therefore pace every
participant to its quantum, however many reads it has queued. For example,
with weights of 250 a tenant with a hundred reads queued and one with two
both send 250 beats per round, the second one as its reads come back from
the memory.

The bands decide whose reads wait. A tenant's beats are bounded by its
contexts over the time a lookup takes, so a tenant with a large weight or
few reads per lookup needs its reads granted with less wait than the others
to reach its share, which a rotation that makes every funded participant
wait alike does not give it. With the bands a heavy participant is served ahead of lighter ones until its credit falls to
theirs, and a participant whose reads were at the memory still holds credit
in a high band when they return, so they go out at once.

Consider three backlogged tenants of weights 226, 100 and 40 at the start of
a round, with nothing left over. The first one takes every grant it has a
read for until its credit is below 128 beats. It then shares band 6 (64 to
127 beats) with the second one, and the two alternate until both are below
64. From there all three take turns in band 5, and so on down. A tenant
whose list is empty for a while simply keeps its band, and its next read
goes ahead of the tenants that have spent more.

The band of every participant is registered from its next deficit, so the
pick only masks the funded requests with the highest band that one of them
holds before the rotation.

An active participant keeps the credit that it could not spend, because its
list can run empty for a while even under a full backlog, when every lookup
it holds waits for the memory or for its own earlier reads. The credit is
capped at two quanta or 32 reads (``CreditReads``) for each unit of weight,
whichever is more, plus ``beats_per_bucket - 1``, the part of a read that a
round may leave. The second figure stops at 510 beats, the largest two
quanta, so the cap is at most ``510 + beats_per_bucket - 1``. Over a
measurement a participant's beats differ from its weight share by its
credit at the two ends and by the credit cut at the cap. A round takes the
sum of the active quanta in beats. With large weights it is longer than the
memory latency (over 3,000 cycles with 16 weights of 200), so a backlogged
tenant always has reads again before the next round and the cap is never
reached. With small weights a round lasts only a few cycles, while a
tenant with one read per lookup can find its list empty for most of a
memory latency, so it keeps up to 32 reads of credit per unit of weight
and sends them when its reads come back. The cap follows the weight so
that every participant can make up the same number of rounds, where one
cap of 32 reads for all would let a tenant of weight 1 in the small build
make up 64 rounds and one of weight 4 only 16. No participant can save up a
burst of more than the cap.

Credit and bands only decide how long a read waits for its grant. A
tenant's beats are also bounded by its contexts over the time each one is
held, and most of that time lies outside the scheduler: the memory latency,
and the wait of a decided lookup for its turn in the tenant's result order.
When that bound is below the tenant's share, its credit sits at the cap,
each of its reads goes on the next normal grant, and the other tenants take
the beats it leaves. Lookups that read an overflow bucket make this likely,
because they take two memory latencies and every later result of the
tenant waits for them.

Credit that covers a read but waits for a tracker slot also holds back the
next round. A primary or update read can be issued only when a slot is
free, and an overflow hop needs none, so while the pool is empty the cycle
goes to a spare grant: a participant with an overflow hop, or one that may
still borrow, is served in the same rotation and charged its beats. The
same spare grant covers a round that leaves every eligible participant
short of a read, which happens with a quantum smaller than a read. Starting
a round while a participant waits for a slot would only lift everyone to the
cap, and the waiting participant would lose its place every time the pool
runs dry.

The quantum, the cap and the threshold of the round test are registered
from the weights, so the round test is one compare and a new weight applies
one cycle after it is written. The four next deficits of gain and grant are
formed from registers alone, and the round start and the grant only select
among them. Credit above the cap, left only by a weight just lowered, is
cut back to the cap.

Grants are paced a little below the R channel. Of every 32 cycles, 30 add
one beat to the normal budget, one adds a beat to a reserve of
``7 + beats_per_bucket`` beats (8 large, 9 small), and one adds nothing. A
read spends ``beats_per_bucket`` beats. The normal budget banks one beat,
and a beat that it has no room for goes to the reserve. Normal grants
therefore run at 15/16 of the beat rate once every participant is
backlogged, and the reserve is spent only by early grants (see Early
service). A beat that the R channel could not take because the decision
path held RREADY low is owed, and the next normal beats pay it before they
add to the budget.

We keep the rate under the R channel for two reasons. A grant rate at or
above it would not move more data, because the R channel carries one beat per
cycle. It would only move the backlog out of the lists, where the weights
apply, into the memory's R queue and the slot pool, where they don't. In the
small build that let the pool run dry, and the spare grants then went to
overflow hops. At the full rate the memory's R queue also never drains,
whereas at 15/16 it holds a few reads on average. In the small build's
``perf_latency`` run, the reads waiting there for the R channel fell from
22.6 to 6.0 on average, and the worst wait of a read past its drawn latency
from 174 to 74 cycles. The cost is the same 1/16 of the memory bound, and
``perf_throughput`` still reaches 0.428 lookups per cycle against a bound of
0.456 (large) and 0.244 against 0.261 (small), above its target of 90%. With 31/32 the reserve would hold
only four beats for the same window bound.

No window of 256 cycles can grant more than ``256 + beats_per_bucket``
beats, because such a window drops 8 beats and starts with at most one beat
in the normal budget and ``7 + beats_per_bucket`` beats in the reserve. An assertion in
``swl_probe_sched_pace`` checks that bound on every window.

Early service
~~~~~~~~~~~~~

A participant is *back from idle* when reads arrive while it is neither
backlogged nor waiting. Those reads are served ahead of the rotation until
they are issued, and the participant's deficit may fall to ``-B_MAX``
reads' worth of beats, the borrowing floor. A backlogged tenant whose list
has just run empty still has lookups in its ingress queue, so it is not
back from idle and never goes ahead of the queued reads of a tenant that
is. We do not use the active state here, because a tenant under its share
often still holds the context of its previous lookup, whose undecided reads
are outstanding, when its next lookup arrives.

Participants served early take turns, one read each, starting after the one
served early last. An early grant takes what the normal budget holds and
the rest from the reserve, so a participant back from idle does not wait
for the budget while the reserve lasts. A full reserve lets eight early
reads go back to back, one per cycle, in both builds. In the small build
early reads then fall back to one every second cycle. The reserve refills
one beat in 32 cycles, and faster while normal beats go unused.

A participant that is no longer active loses a positive deficit and keeps a
negative one. Each time a round starts, every such participant with a
negative deficit gains its quantum, up to zero, and when no participant is
backlogged every negative deficit outside the lists is cleared. Without
that repayment a lightly loaded tenant would collect debt one read at a
time until it could no longer be served early. The floor also keeps early service from starving
the backlogged participants, since a participant cannot take more than
``B_MAX`` reads early beyond what its quantum repays.

Overflow debt
~~~~~~~~~~~~~

An overflow hop is granted whenever its participant is picked, even when the
charge takes the deficit below the borrowing floor. A hop must never wait,
because when every slot holds a primary that hops, nothing else can free a
slot. Every grant is charged all the same. A participant below the floor
issues no primary or update read, early or spare, until rounds have
repaid its debt, and only its hops still go.

The deficit never falls below ``-(B_MAX + R) x beats_per_bucket`` beats, which
is -544 in both builds. After a primary grant the deficit is at least the
floor, and every hop charged later belongs to a primary issued earlier. Each
of those holds its read slot until it hops, and hops only once. An assertion
in ``swl_probe_sched_drr`` checks the bound, and the 12-bit deficit holds it.
In the scheduler testbench a tenant that borrows to the floor with a full
round, all of whose primaries hop while the pool is empty, reaches a debt of
64 beats in both builds with the default seed.

Waits of a tenant under its share
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tenant under its share finds its participant idle when its round arrives,
so the round's reads are served early, the first one in the arrival cycle.
Beyond the fixed path of three cycles from the round to ARVALID, its first
read can wait only in the places below.

.. list-table::
   :header-rows: 1

   * - place
     - wait of the first read
     - worst case
   * - grant budget
     - none while the reserve holds a read, otherwise up to
       ``beats_per_bucket`` cycles
     - none
   * - early service
     - one read of every other participant served early at the same time,
       ``beats_per_bucket`` cycles each, and one cycle when the first read
       is not granted on arrival (the round is queued instead)
     - 17 cycles (large), 9 cycles (small)
   * - AR queue
     - none while ARREADY is high, otherwise one cycle with ARREADY high for
       each read ahead
     - three reads ahead

The later reads of the round follow one per cycle while the reserve lasts,
interleaved with the reads of any other participant served early. The worst
case of early service needs every other participant to come back from idle
within a few cycles of each other. With the other tenants
backlogged, none of them is served early.
The scheduler testbench checks the first read of every round that arrives at
an idle tenant against four cycles plus ``beats_per_bucket`` cycles for each
participant served early between its arrival and its grant, which holds
whether or not the read is granted on arrival, and a lone round against
three cycles. For a sparse
tenant's rounds of two to eight reads, it checks every later read that the
reserve covers against one cycle per read ahead of it in the round, plus
``beats_per_bucket`` cycles per read and participant served early. In its
``busy`` phase every tenant has weight 250 and half of them hold too few
contexts to keep their lists filled, and each tenant's share must stay
within 5% of its weight. In the ``overtake`` phase the same busy tenants
run against a tenant back from idle, whose reads must meet the bounds above
with no other participant served early.

Context quotas
--------------

A tenant takes a context from its guarantee while it holds fewer guaranteed
contexts than its guarantee, and otherwise from the shared pool while it
holds fewer shared contexts than its maximum and the pool has room. The pool
holds ``C`` minus, summed over the tenants, the larger of each tenant's
guarantee and the contexts still charged to its guarantee. Counting the
charged contexts keeps a guarantee that was lowered while in use from being
promised to another tenant. The charge is recorded per context and returned
to the same place at release.

Units
-----

Admission
~~~~~~~~~

Each tenant has a four-entry flop queue holding family, tag and key. The
queues are ``swl_ingress_queues``, which the flow table's admission also uses
with its own entry. It holds one ``swl_fifo`` per tenant and forms
``ingress_space_o``, and admission decodes the push and picks the pop.
``s_lookup_tready_o`` looks only at the queue of the tenant named by the
offered request, so a full queue stalls the stream while the other queues
keep draining. ``ingress_space_o[t]`` is high while queue ``t`` holds two
lookups or fewer. A request that bypasses its empty queue (see below) is not
pushed, so the queues only ever see requests that wait.

Admission takes one cycle, and it works from registered state only. A tenant
is eligible when its queue is not empty and a context can be charged to it.
It is charged to the guarantee while ``CHARGED`` is below ``GUARANTEE``.
Otherwise it is charged to the shared pool, provided the tenant holds fewer
shared contexts than ``SHARED_MAX`` and ``SHARED_IN_USE`` is below the pool.
``swl_rr_arb`` picks one eligible tenant. We then pop its queue head, take
the context that ``swl_free_list`` holds ready, update the counters and
register the broadcast. A request accepted in cycle 0 is broadcast in
cycle 2, or in cycle 1 when it bypasses its empty queue (see below), and one
tenant can be admitted on consecutive cycles.

Round robin alone makes a tenant that has been idle wait behind every
eligible tenant between the pointer and itself, up to ``T - 1`` admissions.
A lookup that finds its tenant's queue empty while the tenant is idle
therefore marks the tenant, and a second ``swl_rr_arb`` over the marked
eligible tenants picks ahead of the pointer. A tenant is idle when
completion's order list holds none of its lookups (``listed`` low) and none
of its admissions is on the way there. The mark is cleared when the tenant
is admitted, so each idle period buys one early turn. The pointer's round
robin sees only the unmarked eligible tenants, and a flag records whether
the tenant admitted last was marked. A marked tenant is never admitted right
after another marked one while an unmarked tenant is eligible, so backlogged
tenants keep at least every other admission and nobody starves. This gives
two bounds:

.. list-table::
   :header-rows: 1

   * - tenant
     - admissions of other tenants ahead of it, at most
   * - marked, with ``E`` other marked tenants eligible
     - 2E + 1 (one when it is the only marked tenant)
   * - unmarked
     - 2T - 1

For example, with 15 tenants backlogged a lookup of the sixteenth tenant
waits for at most one other admission, where round robin alone allowed 15.
Both bounds count admissions while the tenant stays eligible.

The idle condition keeps backlogged tenants out of the early turns. Their
queues run empty now and then, for example while the request stream carries
other tenants' lookups, but their last admissions are still in the order
list, so they wait for the pointer. Without the condition such a tenant
could be admitted twice in a row, once by the pointer and once early, and
with 15 tenants backlogged a lookup of the sixteenth waited behind the marks
of the others for as long as 13 cycles.

The condition looks at the order list rather than at the contexts held,
because a lookup decided by its first read keeps its context until its
other reads have returned, often after its result has been sent. A tenant
under its share that sends its next lookup on that result would otherwise
wait in the round robin for up to ``2T - 1`` admissions.

An admission in cycle 0 is listed from cycle 3, and ``listed`` reaches the
idle flag through the flag's register, which keeps the bit off the port's
path. The flag is therefore held low in the three cycles after each
admission of its tenant, by the admission itself and a two-bit shift
register of the earlier ones, and follows ``listed`` after that. An
assertion checks that the flag is never high while ``listed`` is.

Such a lookup need not wait in the queue at all. When its tenant's queue is
empty, the tenant is idle, a context can be charged to it, and no
other marked tenant is eligible, the request is admitted in its handshake
cycle, straight from the port into the broadcast register, and counts as an
early pick. Apart from the tenant select, the test uses registered state
only, so the port's path stays short. A request that cannot bypass enters the queue and is marked as
before.

The pool is ``C`` minus the sum over the tenants of the larger of guarantee
and charged count. The sum is a wide adder, so we build it over two register
stages. A stale pool is safe while no guarantee rises. A guarantee charge is
made only below the guarantee, so it never raises the larger value, and a
release can only lower it. Shared charges are therefore held off for three
cycles after any guarantee changes and after reset. An assertion checks
every shared charge against the exact pool.

.. list-table::
   :header-rows: 1

   * - state
     - size (large)
     - written / read
   * - ingress queues
     - 16 x 4 x 145 flops
     - request / admission
   * - context records (tenant, charge kind, bank)
     - 512 x 6 flops
     - admission / release, two read ports
   * - charged and shared counts, in-flight count per tenant and bank
     - 10 bits each
     - admission and release
   * - early marks
     - 16 flops
     - request / admission
   * - idle flags and admission history
     - 16 x 3 flops
     - admission / request
   * - owed bubbles
     - 15 bits
     - every cycle

The record of an admitted context is written one cycle after the admission.
The context number is decoded into a row (``C / 32`` rows) and a column (32
columns) and both are registered, together with a copy of the record per
row, so no flop drives all 512 records. A release of that context comes
many cycles later.

Releases are registered as they enter and go to the free list. In the next
cycle both records are read and registered, and in the cycle after that the
counters are decremented. ``idle`` therefore follows a release by one cycle
and ``bank_busy`` by two. A decrement that comes one cycle late only holds a
context back for that cycle. An admission is counted in its own cycle, so the
next cycle's eligibility sees it. Each counter is formed both with and
without the admission from the returns, which are known early, and the grant
only selects between the two.

Bubble pulses add to the owed count. Nothing is admitted while it is
non-zero, and every cycle without an admission takes one off. That includes
the cycle in which the pulse arrives, because that empty slot still reaches
the requester. An assertion checks that the count never saturates.

Completion
~~~~~~~~~~

Completion keeps three 1R1W RAMs indexed by context, and a decided flag per
context in flops.

.. list-table::
   :header-rows: 1

   * - array
     - content
     - written / read
   * - info RAM
     - tag, tenant, family, default route of the lookup's bank
     - append / decision
   * - result RAM
     - ``result_t``
     - one cycle after the decision / pick
   * - link RAM
     - successor in the tenant's order list
     - append / pop
   * - decided flags
     - ``C`` flops
     - cleared at admission, set by the decision

A decision in cycle 0 reads the info RAM and sets the decided flag. In cycle
1 the result is formed and written. A DEFAULT decision becomes DEFAULT with
the bank's next hop when the bank's default route is valid, and MISS
otherwise. The route is looked up at append and kept in the info RAM, which
keeps the wide select off the RAM output. A bank in use cannot be written,
so it is the route in force at the decision. The tenant can be picked in
that same cycle, and the result then goes from the write data straight into
the output register, so TVALID rises in cycle 2. It may pass results of
other tenants that wait in the read stage or the spare FIFO, which then
stay in the FIFO, but not one of its own tenant. In that case, or when the
output register is held by TREADY low, the read stage takes the result from
the write port, because a 1R1W read of the address being written returns
unknown data, and TVALID rises in cycle 3 at the earliest.

Admissions are registered as they enter, so that the admitted context
number drives only that copy, and a lookup is appended to its list and its
information written one cycle after the broadcast. Its decision comes many
cycles later.

Each tenant keeps the head, next and tail of its order list in flops, with a
decided flag for the head and one for next. A decision sets the flag of the
head or next entry that it names. A tenant is ready when its head is decided
and its credit counter exceeds the number of its results already picked and
not yet sent. The credit part comes from four flags per tenant, set when the
counter exceeds 0, 1, 2 and 3, which are formed from the next counter value
and selected by the reserved count, so readiness is read from flops. One
ready tenant is picked per cycle. Every tenant forms its list state both
after a pop and without one before the grant is known, and the grant bits
only select, with the RAM addresses taken by AND-OR over them. On a pop,
next and its flag become the head. The link of the new head is read in the
same cycle and lands one cycle later, where it is used straight from the RAM
output if the tenant is picked again. Its decided flag is read from the flag
vector at that point, beside the arbiter rather than behind it, so nothing
after the pick indexes a per-context vector. When the new head is the tail,
the lookup appended in that cycle, if any, becomes next without a link read.
The link RAM is read in every cycle in which some tenant has a link to fetch,
so its read enable does not wait for the grant, and only a read made by a
pop is used.

The per-context decided flags are read only by that refill. Both writes land
one cycle late from a registered row and column decode, as in admission, so
the refill also compares its context with the decision of the current and
the previous cycle. A clear at admission lands long before the context can
come up by a refill.

The pick is round robin, with the same early turn as admission: a tenant
whose list was empty when a lookup was appended is marked, a marked ready
tenant is picked ahead of the pointer, and a marked tenant is never picked
right after another marked one while an unmarked tenant is ready. The round
robin sees only the unmarked ready tenants. If it also saw the marked ones,
it could pick one of them, and the early arbiter could then pick another
marked tenant next. A flag records whether the tenant picked last was
marked. The bounds of the admission table hold here, counted in picks of
other tenants while the tenant stays ready. A result of a tenant that had
nothing else in flight therefore waits for at most one pick of another
tenant. An assertion checks the rule on marked picks in every top-level
test.

A picked result passes a read stage, a two-entry spare FIFO and the output
register. A pick is allowed while these hold fewer than three results, so
the pick never depends on TREADY and one result per cycle is sustained.
Credits are taken at the handshake. A credit transfer is registered as it
enters and added one cycle later, so the input port drives nothing but that
register. Every counter and its four flags are formed both with and without
a result of its own tenant sent, and TREADY only selects between the two.

Hashing
~~~~~~~

The hash unit takes one admitted lookup per cycle and gives the filter word
and three bit positions of every slot three cycles later. The first stage
reads the lookup's family configuration from its tenant and bank, which is a
wide multiplexer, and registers only what the filter needs: the ``NB``
lengths, the slot valid bits gated by the lookup's enable, the region and the
low 30 bits of the salt. Beside it, the same stage forms the prefix XORs of
the key described next, which depend on the key and the matrix only. Bits 63:30 of the hash select the bucket and are
computed by the probe scheduler, so this unit never forms them.

The prefix XORs use the linearity of H3. The part of the hash that comes
from the masked key is the XOR of the matrix rows of the key's set bits among
its first ``L`` bits, so we compute these prefix XORs once for all slots. The
key is cut into sixteen 8-bit chunks. Each chunk keeps its partial sums
(``chunk_part[c][r]``, the first ``r`` rows) and a Kogge-Stone scan gives the
XOR of all chunks below each chunk (``chunk_prefix[q]``). Both are registered.
The scan starts from each chunk's sum, which is a three-level tree of its own
and not the end of the partial-sum chain, because that chain set the clock
of the large build. In the second stage a slot with length
``L = 8q + r`` takes ``chunk_prefix[q] ^ chunk_part[q][r]``, then adds the
rows of the length and family bits and the salt. A length of 128 or more
selects the whole key, as ``prefix_mask`` does. For example, length 20 takes
the prefix of chunks 0 and 1 and the first four rows of chunk 2. The
per-slot select by length is most of the unit's area, about 128 select cells
per hash bit and slot.

The third stage forms ``region_base | (h[11:0] & region_mask)``, clears the
word bits above the bank size and splits bits 29:12 into the three bit
positions. Slots at or above ``NB`` leave the unit with all fields zero.

The valid of the third stage is also sent out as ``hashed_early_valid``, which
is high exactly one cycle before ``hashed_valid``. The Bloom unit decides its
filter writes from it.

Bloom filter banks
~~~~~~~~~~~~~~~~~~

Each of the ``NB`` banks is a ``swl_ram_1rw`` of ``bank_words`` x 64 bits.
In the cycle of ``hashed_valid`` every bank with a valid slot reads its word,
and the bit positions are registered beside the read. In the next cycle the
three bits are selected from the read data and ANDed with the slot's valid
bit, and the candidate vector is registered, giving a latency of two cycles.

A filter write from the update engine is taken into a pending register while
it is free (``fw_ready``). The unit pulses ``hold_req`` once in the cycle
after the handshake so that admission leaves a bubble. The write is decided
a cycle ahead from the hash unit's ``hashed_early_valid``. In a cycle in
which that signal is low and a write is pending, the unit sets the write
enable of bank ``fw.bank`` for the next cycle, which has no lookup at the RAM
stage, and the word is written then. That cycle can come before the
requested bubble arrives, because any empty cycle will do. A lookup whose
read comes after the write cycle sees the new word, and an earlier one sees
the old word. A write never shares a cycle with a lookup read, so the single
RAM port needs no arbitration.

Every bank keeps its own copy of the pending word and address, loaded while
``fw.bank`` names the bank, and its own flops for the write enable and the
address select. The macros of a bank (sixteen in the large build) load the
write enable, data and address heavily, so no flop that drives them is shared
with another bank, and the address select is kept apart from the write
enable. The select is set in every cycle without a lookup in which
``fw.bank`` names the bank, whether or not a write is pending, so synthesis
does not merge it with the write enable. This costs 78 flops per bank in
the large build, about 2,500 in all.

Priority select
~~~~~~~~~~~~~~~

Priority select holds the state of every context from its candidate vector
to its release. A lookup of a disabled tenant is decided ERROR at arrival,
and a lookup without candidates is decided DEFAULT. Neither makes a read.
Any other lookup writes its candidates, its first round, its round bounds,
family and bank into the candidate RAM. Its first round is the first
``budget`` candidates counted from slot 0. A budget of zero acts as one. A
round is a run of consecutive candidates, so we keep the requested set as a
mask of every slot up to the last candidate requested. The bounds mark every
``budget``-th candidate, and a further round runs up to the lowest bound
above the mask, or to the last candidate when there is none. For example,
with a budget of 3 and candidates in slots 1, 4, 5, 9, 12 and 20, the bounds
are slots 5 and 20, the first round is slots 1, 4 and 5, and the second is
slots 9, 12 and 20.

The prefix popcount of the candidate vector is formed in the arrival cycle
and registered. The budget compare and the bounds get a late stage of their
own, which also writes the candidate RAM. When the budget of the lookup's tenant and bank is at least
``NB`` (a registered flag per tenant and bank), every candidate is in the
first round, and the round is presented in the cycle after the arrival
without waiting for the count. Otherwise the round comes from the late
stage, one cycle later. An arrival right behind a late one also takes the
late stage, so rounds keep their order and one still leaves per cycle. The
first cycle without an arrival ends such a run.

Outcomes pass through a two-stage read-modify-write pipeline. Stage 0 reads
the candidate RAM and the state RAM of the outcome's context. Stage 1 adds
the slot to the resolved vector and keeps the lowest hit or error as the
best. It decides the lookup when every candidate longer than the best has
resolved, or when every candidate has resolved. When the current round has
missed in full it forms the next round from the bounds with a prefix OR,
which needs no count, and it writes the state back. An
outcome in cycle 0 gives its decision in cycle 2. A fresh flag per context,
set at arrival, stands for the initial state, so the state RAM is never
cleared. Two outcomes of one context in consecutive cycles would read the
RAM in the cycle it is written, so stage 1 takes the state from a copy of
the last write instead. Stage 1 merges the outcome into each of the three
states it may start from (that copy, the initial state and the RAM data) and
then selects among the results, so the two select flops, which drive about a
hundred loads each, are off the path through the merge.

.. list-table::
   :header-rows: 1

   * - storage
     - contents
     - written by
   * - candidate RAM, ``C`` x 98
     - candidates, first round mask, bounds, family, bank
     - late stage
   * - state RAM, ``C`` x 104
     - resolved vector, requested mask, decided, best slot, status, length,
       next hop
     - stage 1
   * - flags, ``C`` flops each
     - fresh, idle (every requested outcome is in), sent
     - arrival, stage 1, sent pulse
   * - pending decisions, ``C`` x 2 flops
     - lookup decided at arrival and not yet output, ERROR or DEFAULT
     - arrival, decision output
   * - pick pointers, ``C / 32`` x 5 flops
     - next context of each group to look at
     - decision output
   * - further rounds, ``C`` x 47 RAM and 4 x 47 flops
     - rounds waiting for a cycle without an arrival
     - stage 1, round output
   * - waiting arrivals, 16 x 47 flops
     - first rounds that met a stalled round register
     - arrival, round output

An arrival round takes the round register whenever the register is free. A
further round takes it when no arrival does. Otherwise the further round
waits and pulses ``hold_req``, and the bubble comes back about eight cycles
later as a cycle without an arrival, in which the oldest waiting round
leaves. A context has at most one round waiting, so further rounds wait in a
``C``-entry RAM queue that cannot overflow, whatever ``round_ready`` does. A
four-entry ring in front of the RAM takes the RAM read and a round that
finds the RAM empty in the same cycle. Reads run ahead of the buffer so that
it is never empty while the RAM holds rounds, because a bubble that finds
nothing to send is lost.

An arrival that meets a stalled round register waits in a 16-entry flop
queue and also pulses ``hold_req``. Waiting arrivals leave ahead of further
rounds. The scheduler keeps ``round_ready`` high, so at the top level this
queue stays empty, but the unit keeps its contract for any ``round_ready``.
A lookup admitted in cycle 0 reaches the round register in cycle 6, or 7
through the late stage, and a pulse stops admission from the next cycle on,
so up to eight first rounds can still come after a pulse. Once eight
arrivals wait we therefore pulse in every cycle, which keeps admission
stopped and leaves room for those eight. The owed pulses of waiting rounds
wait meanwhile. The hold level is a parameter of the front pipeline depth,
and an assertion checks that the queue never overflows.

A decision from stage 1 always takes the decision register. A lookup decided
at arrival sets a pending bit instead, and pending decisions leave in cycles
without a stage 1 decision. A round robin over the groups of 32 contexts
with a pending bit chooses a group into a register. In the next cycle the
first pending context of that group at or after the group's pointer is
taken into a two-entry queue, which feeds the decision register, and the
pointer moves past it. The pick rotates over the 32 bits by a prefix OR, as
the scheduler's round robins do. Context and status are taken from the
group by AND-OR over its bits, so no context number selects out of a flag
vector. A pending bit is cleared by the queue level alone, because the stage
1 decision comes too late in the cycle to reach every bit. While the queue
is full, the group register keeps its group and the group round robin stays
where it is, so a group never loses its turn to stage 1 decisions. While
outcomes keep deciding lookups, pending decisions can pile up well beyond
what a small queue would hold. One bit per context bounds them by the
context count without any backpressure.

Stage 1 can decide in every cycle for as long as the R channel brings a
deciding beat in every cycle, and under full load such a run lasts hundreds
of cycles. We therefore make free cycles on purpose. RREADY is the only
backpressure into stage 1, because a beat that the read tracker does not
take in cycle ``n`` leaves no stage 1 decision in cycle ``n + 4`` (beat
register, compare, resolve into the outcome flop, then stage 1). The
decision unit asks the read tracker, through the registered ``skip_beat``,
to hold RREADY low for one cycle. A request in cycle ``t`` keeps RREADY low
in ``t + 2`` and leaves stage 1 empty in ``t + 6``, and a pending decision
takes that cycle as any other free one.

The unit counts the decisions without reads that are owed a free cycle,
from the arrival that decides them to the cycle they leave the queue, and
asks while that count is larger than the number of requests made in the
last six cycles. It asks only where stage 1 holds those decisions back. In
the large build a lookup decided at arrival asks in its arrival cycle when
stage 1 decided in at least 12 of the last 16 cycles, and otherwise the
unit asks once the queue was blocked in four cycles in a row. With two
beats a bucket (small and reduced builds) stage 1 rarely decides in two
cycles running, because each decision takes two beats and only interleaved
beats of different reads bring two together, so there we ask only after
the queue was blocked in two cycles in a row. In a sparser stream of stage
1 decisions the free cycles mostly come by themselves, and a request there
would cost a beat for nothing.

Requests spend tokens from a bucket of four, refilled by one every four
cycles, so in any ``n`` cycles there are at most ``4 + ceil(n / 4)``
requests. For example, in a dense stream of stage 1 decisions, a lookup
without candidates that arrives in cycle 0 asks in cycle 0, enters the
queue in cycle 4 and takes the free cycle 6, and its DEFAULT is in the
decision register in cycle 7. Three more that arrive in cycles 1 to 3 ask
in their own cycles and leave in cycles 7 to 9. In a stream that is busy
but below 12 of 16, the same four wait for the queue to be blocked four
times and leave about eight cycles later.

Each request costs one R beat, since the memory keeps the beat and presents
it again a cycle later. The read tracker reports every cycle in which a
beat was presented with RREADY low, and the probe scheduler's grant budget
pays for it with its next normal beat. The reads granted therefore never
outrun what the R channel can carry. A request is made only while a
decision without reads is owed, which is several cycles before its result
leaves the block. RREADY is therefore low only between such a lookup's
request and its result, as Read requests in the interface specification
requires. Assertions check the request rate and the count.

A pending context's group is loaded at least once in every ``C / 32``
loads, and within the group the pointer passes each of the other 31
contexts at most once before it reaches the waiting one. A lower context
that keeps arriving therefore cannot hold back a higher one. A pending
decision is taken within ``C + 1`` cycles in which the queue has room, and
the queue fills only behind stage 1 decisions. A decision without reads
reaches the decision register at most ``C + 6`` cycles after its candidate
vector, plus one cycle for each stage 1 decision in that time. While no
outcome decides a lookup, that is 518 cycles in the large build and 262 in
the small one. Stage 1 keeps its priority, because a lookup of eight reads
uses the whole latency target and a stage 1 decision that waited would need
a store of ``C`` decisions.

The skipped beats keep this wait short in practice. Under a stage 1 decision
in every cycle, a lone decision without reads reaches the decision register
7 cycles after its candidate vector when it asks on arrival, against 5 with
no stage 1 decisions, and within 14 when it waits for four blocked cycles.
Every other decision without reads that waits at the same time adds at
most 4 cycles once the tokens are spent. With the pipeline table under
Latency budget, a lone lookup decided at arrival that asks on arrival has
its result 15 cycles after its request. In the top-level tests
``decision_run`` and ``decision_loaded``, with 15 tenants backlogged (3 in
the small build), such lookups take at most 22 and 23 cycles from request
to result in the large build, and at most 18 and 16 in the small one. With
two beats a bucket the skip comes six cycles later (13 cycles from the
candidate vector to the decision register under a flood of stage 1
decisions), and such a flood needs the memory to interleave the beats of
many reads.

An assertion in ``swl_prio_select_decisions`` follows up to four pending
contexts at a time and checks the ``C + 1`` bound. The priority select
testbench checks every decision without reads against the cycle bound. In
its overload phase, context 31 waited at most 74 cycles (large) and 56
cycles (small) behind lower contexts that kept arriving and outcomes that
decided a lookup in every second cycle on average. Its outcome flood phase
offers an outcome in every cycle, models the skipped beats and checks the
14 and 4 cycles above (13 and 4 with two beats a bucket) for each decision
without reads, the request rate, and that the skips never outnumber the
lookups decided at arrival.

The flags are written one cycle late from a registered row and column
decode of the context number, as in admission. Each read compares its
context with the write still on its way: the fresh flag at stage 0 with the
stage 1 write of the previous cycle, the idle flag at the sent pulse with
the same write, and the sent flag at stage 1 with the sent pulse of the
previous cycle. An arrival is never followed in the next cycle by an outcome
or a sent pulse of its own context, so its writes need no compare. Pending
decisions are set the same way, a cycle later than the arrival.

Port 0 releases a context on its sent pulse when its idle flag is set. Port
1 releases it from stage 1 when the last outcome makes it idle and it has
been sent, counting a sent pulse in that same cycle. Exactly one port
therefore releases each context, and the two ports never name the same
context in one cycle. A lookup without reads is idle from arrival. Issue
reports are used only by simulation checks, for example that an issue names
a requested slot of an active context.

Probe scheduler
~~~~~~~~~~~~~~~

The scheduler keeps two linked lists per tenant: the contexts with requested
primaries, in the order their rounds were accepted, and the overflow hops,
linked through storage indexed by read slot. We keep the head and the next
element of every list in flops, and the rest in a link RAM in which the
entry at an element's address holds its successor's identifier and payload
(the request vector with family and bank, or the hop's bucket). When a grant
pops a head, next moves up and the successor of the new head is read in the
same cycle, so it lands before next is needed even when a tenant issues one
single-slot context per cycle. A round for a tenant with fewer than two
elements goes straight into the flops, otherwise it is written behind the
tail. The update engine's reads wait in a two-entry queue.

A grant takes one cycle and picks one participant, within the grant budget
described under deficit round robin. A tenant sends its oldest
hop if it has one, otherwise the lowest set slot of its head context, which
is then cleared, and the context leaves the list with its last slot.
Primaries and update reads take the tracker's free slot in the grant cycle.
Two stages follow:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - grant
     - DRR, list pops, slot take
   * - configuration
     - key store read (primary), context and slot read (hop), length, salt
       and table fields of the context's bank and family
   * - hash
     - key masked to the length, H3 bits 63:30, bucket address, slot entry
       write, push into the AR queue

The AR queue has four entries, and a grant needs a free entry counted over
the queue and both stages, so the grant never depends on ARREADY of the same
cycle and at most three reads are ahead of a granted read. Four entries is
the least that sustains a grant per cycle. A round accepted in cycle 0 by an
idle tenant has its first read granted in cycle 0 and ARVALID in cycle 3, or
ARVALID in cycle 4 when the read had to be queued. Issues are reported from the queue head
in the AR handshake cycle.

The grant budget (``swl_probe_sched_pace``) keeps a 5-bit phase, the normal
budget of one beat and the reserve of ``7 + beats_per_bucket`` beats. It registers whether
the next cycle allows a normal and an early grant, forming both flags for a
grant and for none, so the grant only selects them. The deficit is a 12-bit
signed count, and the credit cap keeps it far below +2047 (511 beats at
most).
``round_ready`` and the update engine's ready come from a flop that is set in
the first cycle after reset, so neither follows the reset net.

Read tracker
~~~~~~~~~~~~

The read tracker owns the read slots. The scheduler takes a slot from
``swl_free_list`` when it issues a primary, the slot is the read's ARID, and
the read keeps it through an overflow hop until its final outcome or update
data leaves. The slot table, written at issue, holds the candidate's
context, tenant, family, length and masked key, so nothing about the lookup
travels with the read. The free list keeps up to three slots in a queue in
front of its bitmap and refills it by the queue level alone, so the grant
reaches only the queue.

Every R beat passes three stages. In the cycle the beat arrives we register
it and start the slot table read with RID as the address. In the compare
stage each 32-byte half of the bucket is checked by one
``swl_read_tracker_compare``. A half holds at most two IPv4 entries or one
IPv6 entry in a 24-byte window, so the large build uses two instances and
the small build one. Tenant, length and prefix matches are registered
without the valid bits. In the resolve stage the matches are qualified with
the header, the lowest matching entry wins, and the outcome, overflow hop or
update data is registered to the outputs. The result leaves three cycles
after the last beat, and the slot is released in that cycle. RREADY is a
flop, low in reset and high after it except in the cycle after priority
select asks for a skipped beat (see Priority select).

.. list-table::
   :header-rows: 1

   * - array
     - large
     - small
     - written / read
   * - slot table
     - 512 x 161, register file macros
     - 256 x 161
     - at issue / in the beat cycle
   * - hop flags
     - 512 flops, reset
     - 256 flops, reset
     - at resolve / at compare
   * - first-beat state
     - none
     - 256 x 63, register file macros
     - at resolve of a first beat / at compare of a second beat
   * - update first halves
     - none
     - 16 x 256, flops
     - at compare, by update context

A read with an error response on any beat resolves as ERROR, whatever its
entries hold. A primary that has no error and no match, and whose header
holds an overflow pointer, is checked against the tenant's window at
resolve. Inside the window we send the hop, keep the slot and set its hop
flag. The overflow read then resolves like a primary, except that its own
pointer is ignored. Outside the window the candidate resolves as ERROR and a
window error event is raised.

In the small build the beats of different reads may interleave, so a first
beat cannot be finished on its own. Its error, hit and next hop, the valid
bits of the two later entries and the overflow pointer are written per slot,
and the second beat (RLAST) reads them back. When the second beat directly
follows its first, the read falls in the cycle of the write. The write data
is then forwarded through a register, because the RAM returns unknown data
in that case. The first half of an update bucket is stored by update
context until the second half arrives.

Update engine
~~~~~~~~~~~~~

The update engine (``swl_update``) takes commands in order and starts up to
one per cycle. Each ADD or DELETE runs on its own update context, of which
there are ``U`` (32 large, 16 small). A context reads its primary bucket,
and the linked overflow bucket when it needs one, decides its writes from
the returned data and issues them one at a time, each after the previous
write's response. Every command also takes an entry in a retirement queue
of ``4U`` entries when it starts, so the queue bounds the commands in
flight. Once a command is done, its filter word goes to the Bloom unit as
soon as every earlier command of the same tenant has passed its own filter
step, and commands of other tenants do not hold it. Responses leave the
queue in global command order, each after its filter word. A DELETE writes
once the earlier FILTER_WRITEs and EPOCH_SWITCHes of its tenant, and the
earlier ADDs of its tenant whose route nests with its own, have passed their
filter step, and the drain of the flip that it shares with the other DELETEs
of its tenant has ended. A DELETE whose route nests with the route of an
earlier command in flight reads only after that command's last write
response. FILTER_WRITE, EPOCH_SWITCH and a command that fails a check take
no context.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``swl_update.sv``
     - intake skid buffer, check stage, start stage, instances
   * - ``swl_update_check.sv``
     - the checks of one command against its tenant's configuration, and
       its filter word against every tenant's regions
   * - ``swl_update_ctx.sv``
     - context records and states, read requests, bucket compare and
       decision, write building, write responses
   * - ``swl_update_write.sv``
     - two-entry write queue and the AW and W driver
   * - ``swl_update_arb.sv``
     - round-robin arbiter, in two levels of groups of eight from 16
       requesters up, flat below
   * - ``swl_update_retire.sv``
     - retirement queue, per-tenant counts, filter pick and filter write,
       epoch switch request, response queue
   * - ``swl_update_turn.sv``
     - DELETE and spare turns, shared flips, one fence per tenant
   * - ``swl_update_fence.sv``
     - undecided lookups per tenant and generation

Intake and checks
^^^^^^^^^^^^^^^^^

A command enters a skid buffer, so ``s_update_tready_o`` comes from flops.
It opens one edge after reset, together with BREADY. In the next cycle the
check stage reads the tenant's live registers and both of its configuration
banks and registers one status. A command that fails a check takes the
first failing status in this order, with step ``UpdStepCheck``:

.. list-table::
   :header-rows: 1

   * - status
     - commands
     - condition
   * - ``UpdErrOpcode``
     - every
     - op outside 1 to 4, or tenant ``T`` or above
   * - ``UpdErrWindow``
     - ADD, DELETE
     - the tenant's ``ENABLE`` is clear
   * - ``UpdErrConfig``
     - ADD, DELETE
     - length above 32 (IPv4) or 128 (IPv6)
   * - ``UpdErrWindow``
     - ADD, DELETE
     - byte address of the primary bucket (index x 64) outside the tenant's
       window
   * - ``UpdErrSpare``
     - ADD with ``spare_valid``
     - spare outside the window, or inside the table of a family that has a
       valid slot in either bank, whether or not the spare would be used
   * - ``UpdErrFilterRegion``
     - FILTER_WRITE, ADD and DELETE with ``filter_valid``
     - bank ``NB`` or above, word at or above the words per bank, word
       outside the region of the command's family in both banks, or word
       inside a counting region of another tenant

A word is inside a region when it is at or above the base and its distance
from the base is below the region size, which is a subtract and a mask test
on the distance. Every region that passed its configuration check is
aligned, and then this is the same as agreeing with the base above the
mask, but the shadow banks of other tenants need not have been checked.

The test against other tenants is the widest of the checks: the word
against four regions (two banks, two families) of every tenant, 64
compares in the large build. The check stage makes them all, ANDs each
with its family's "has a valid slot" bit, masks out the command's own
tenant, and registers one hit bit per tenant into the start stage beside
the status. The start stage ORs the ``T`` bits and turns an ``UpdOk`` of a
command with a filter word into ``UpdErrFilterRegion``. The other checks
rank above this one, so nothing else needs to see the hits. The fold costs
a few gates in front of the start decision and no cycle, and one command
can still start per cycle. The configuration is sampled when the command
enters the start stage, for the hit bits as for the status.

The engine also counts, per tenant, the commands between their handshake
on ``s_update`` and their response handshake, and sends the register file
one registered "command in flight" bit per tenant. A tenant's count can
reach ``4U + 5`` (the retirement queue, both entries of the response
queue, the start stage and both skid entries). The bit rises in the cycle
after the command handshake and falls in the cycle after the response
handshake. A command naming a tenant of
``T`` or above is not counted.

A second count per tenant holds the failed responses that have left,
those with any status other than ``UpdOk``. Each command takes its
tenant's count in the first cycle in which it is presented (TVALID high),
and a register holds that sample while TVALID stays high without TREADY,
so the command enters the skid buffer with the count as it stood when it
was first presented, however long it then waited. The sample is read from
the count register, so a response leaving in that first cycle is not in it,
and the intake has no path from the response handshake. A register marks
a command presented and not taken, and a handshake or TVALID low clears
it. The count rides with the command into its context, where a spare ADD
compares it at its turn (see below).

FILTER_WRITE writes its filter word whatever
``filter_valid`` says, EPOCH_SWITCH ignores the filter fields, and a DELETE
ignores the spare. The prefix is compared and written as given, with IPv4
in bits 127:96, and bits below the length are not checked. The configuration
is sampled at the check, and a later APB write to a shadow bank does not
change the outcome of a command already past it.

Start and bucket locks
^^^^^^^^^^^^^^^^^^^^^^

The start stage holds one command. An ADD or DELETE that passed its checks
starts when a context is free and the retirement queue has room. Other
commands start as soon as the queue has room. The lowest free context is
taken.

A context reads its bucket only once no earlier context holds the same
primary bucket. The overflow bucket of a primary is only ever touched under
its primary's lock, so the lock covers it too. The bucket is compared
against all ``U`` context records while the command is in the check stage,
and the vector of holders is registered with it. The comparison also takes
in the context being started in that cycle. The command takes the vector
into its context, where it waits in its own state until every holder has
been freed. The vector only loses contexts, because a later command can
take a context only after this one started. Contexts that wait count as
holders too, so three commands on one bucket read in command order. A
command that waits for a lock therefore holds up no later command, and
only contexts and queue entries bound how many commands wait. For example,
a DELETE of a route whose ADD is still writing waits in its context while
the commands behind it on other buckets start and run.

Reads and decisions
^^^^^^^^^^^^^^^^^^^

Contexts that want a read are served in round-robin order, one per cycle,
into a register that is held until the probe scheduler takes it. The read
tracker returns the whole bucket with the context number and an error flag.
In the cycle it arrives we compare its entries against the context's
tenant, length and prefix, note which entries carry the unused length code
(255) and check the overflow pointer against the tenant's window. One cycle
later the context's next step is decided:

.. list-table::
   :header-rows: 1

   * - bucket read
     - found
     - next step
   * - primary or overflow
     - read error
     - done, ``UpdErrReadResp``, step of that read
   * - primary
     - overflow linked
     - read the overflow bucket, or ``UpdErrWindow`` with step
       ``UpdStepOverflowRead`` when its pointer is outside the window
   * - primary without overflow, or overflow
     - valid entry with the command's tenant, length and prefix (the
       primary's first, then the lowest)
     - ADD: write the next hop. DELETE: wait for the turn
   * - primary without overflow
     - no match
     - DELETE: ``UpdErrNotFound``. ADD: the lowest free entry, else wait for
       the turn to write the spare, else ``UpdErrFull``
   * - overflow
     - no match in either bucket
     - DELETE: ``UpdErrNotFound``. ADD: the lowest free entry of the
       primary, else of the overflow bucket, else ``UpdErrFull``

``UpdErrNotFound`` and ``UpdErrFull`` carry step ``UpdStepCheck``.
The match and free entries of the primary are kept in the context until the
overflow bucket returns. Every ADD and DELETE reads a linked overflow bucket,
even when the primary already holds the key, so the number of update reads
depends on the bucket headers alone.

An entry is free only when its valid bit is clear and its length byte holds
the unused code. A lookup read that is torn between the two 32-byte halves
can pair a newly set valid bit with the old contents of the entry, so an
entry that could be taken must never match anything. A zero-filled entry
would match a /0 route of tenant 0, and an entry whose DELETE failed on the
length write still holds its old key. Tables must therefore be filled with
the unused code before use, and an all-zero table reads as full.

Writes
^^^^^^

Each write is one whole-bucket burst with AWID the context number, and WSTRB
selects the bytes that change. In the small build the bucket goes out as
bytes 0 to 31 and then 32 to 63. The writes of each command kind, each
issued after the previous one's response:

.. list-table::
   :header-rows: 1

   * - command
     - writes in order
   * - ADD, key found
     - next hop (three bytes of the entry)
   * - ADD, free entry
     - the whole entry with its valid bit still clear, then header byte 0
       with the valid bit set
   * - ADD, spare
     - the spare bucket whole (header with entry 0 valid and no overflow,
       the entry in slot 0, every other entry with length 255 and the rest
       zero), then header bytes 0 to 4 of the primary with overflow valid
       and the spare as pointer
   * - DELETE
     - header byte 0 with the valid bit cleared, then the length byte set
       to 255, then, when the entry was in the overflow bucket and no valid
       entry is left there, header byte 0 of the primary with overflow
       valid cleared

Header bytes are written from the copy taken at the context's own read,
which the lock keeps current. An unlink leaves the stale pointer bits in
place. A write response of SLVERR or DECERR ends the command with
``UpdErrWriteResp`` and the step of that write (``UpdStepEntryWrite`` for the
entry and next hop, ``UpdStepHeaderWrite`` for any header byte,
``UpdStepSpareWrite``, ``UpdStepLengthWrite``). Writes already acknowledged
stay, and the filter word is not written. The context is freed at its last
write response, or at its decision when it has nothing to write, and its
lock goes with it.

Contexts ask for writes in round-robin order. The granted context is
registered, its record is formed into bytes and strobes in the next cycle
and pushed into a two-entry queue, whose head drives AW and W independently
and leaves with its last beat. Both round-robin arbiters of the contexts
pick a group of eight first and then a context inside it, which keeps their
carry chains short.

Filter words, retirement and turns
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A lookup of tenant ``t`` tests only ``t``'s filter regions and reads only
buckets in ``t``'s window, so a filter word only has to wait for the
earlier commands of its own tenant. Each entry of the retirement queue
carries its tenant's push count (8 bits in the large build, 7 in the
small one), and the queue keeps, per tenant, the count of commands that
have passed their filter step. An entry is ready for that step when it is
done and its count equals its tenant's filtered count, which makes it the
oldest unfiltered command of that tenant. All ``4U`` compares run in
parallel and are registered, so each tenant has at most one ready entry
and a tenant's next entry is ready two cycles after the previous one was
picked.

A two-level round-robin arbiter, as for the contexts, picks one ready entry
per cycle. An entry that succeeded and carries a filter word is
picked only when the filter register is empty, which keeps ``fw_ready``
off the arbiter path, and waits there until ``fw_ready``. The Bloom unit
takes at most one word every two cycles, so this costs no rate.
Any other entry, such as a failed command or an EPOCH_SWITCH, passes the
step without a word. For example, take a slow ADD of
tenant 1 whose read takes 2,000 cycles, followed by an ADD and a DELETE of
tenant 2. Tenant 2's ADD writes its filter word as soon as its own last
write response is in, and its DELETE then takes its turn and makes its
writes, while tenant 1's ADD still waits for its read. Their responses
still follow tenant 1's.

The head of the queue leaves once it has passed its filter step, its word
has left the filter register and the response queue has room.
``update_err_o`` pulses with the tenant one cycle after an error leaves.
The response queue has two entries, and TREADY low fills it and then stops
retirement only. With TREADY held low the retirement queue fills, and then
the start stage and the command stream stop.

An ADD that needs its spare and a DELETE that found its entry wait in
their contexts for a turn. Each context offers its tenant and push count,
and the turn is compared against the filtered counts in the same way. The
compare is registered for timing, so a turn comes one cycle after the last
earlier command of the tenant passed its filter step. A spare ADD writes as
soon as every earlier command of its tenant has passed its filter step,
because each of those has had its last write response by then. An earlier
DELETE may still be emptying the same bucket under another primary, and it
is always of the same tenant, since the spare and every overflow bucket a
command may touch lie in its tenant's window.

A spare ADD is refused instead by the spare refusal of the interface
specification: an earlier command of its tenant failed, whatever its
status, and had not responded before the ADD was first presented. A
DELETE that failed at its check, at a read or at a write can leave the
bucket that was to be emptied linked under its old primary. Every command
passes the filter pick with its final status, a check failure as it is
pushed and every other failure when its context finishes, so the queue
counts, per tenant, the commands past their filter step whose status is
not ``UpdOk``, a refused spare ADD among them. The response count counts
the same commands as they leave. Once the ADD is in order, every earlier
command of its tenant is in the pick count and no later one can be, so the
ADD compares it with the response count that it took at first
presentation. If they differ, the context goes to a refused state, and
refused contexts leave one per cycle, lowest first, through a third
completion port with ``UpdErrSpare`` at ``UpdStepSpareWrite``. The
compare, a ``T``-way select and a ``FailW``-bit inequality per context,
is registered with the order compare. Both counts wrap at ``FailW`` bits
(8 large, 7 small). The difference is the number of earlier failed
commands that were in flight when the ADD was first presented, no more
than the ``4U + 5`` that a tenant can have in flight, since no command
behind the ADD can be taken before it.

A DELETE only needs the earlier commands of its tenant past their filter
step that can bring a route, a filter bit or a bank that its fence must wait
for. Those are the FILTER_WRITEs and EPOCH_SWITCHes, which carry no route,
and the ADDs whose route nests with its own. A lookup's result depends only
on routes that contain its key, and any two of those nest, so an ADD of a
route apart commutes with the DELETE for every lookup. The queue finds the
entries while the DELETE is in the check stage. Every entry keeps its
family and the top 16 bits of its prefix and of its length mask, and each
entry of the DELETE's tenant not yet past its filter step is marked when it
is a FILTER_WRITE or an EPOCH_SWITCH, or an ADD of the same family whose top
bits agree with the DELETE's under both masks. The entry being pushed in
that cycle is compared from the push inputs. The vector is registered with
the command into the start stage and then into its context, and both drop
an entry in the cycle it is picked for its filter step. The DELETE is in
order once its vector is empty. This is registered like the spare ADD's
compare, and the turn also needs an empty filter register and an empty
admission cycle since the last filter write. The Bloom unit writes a filter
word only in a cycle without a lookup at its RAM stage, which admission's
bubble provides, so a lookup admitted between the filter handshake and the
empty admission cycle can still test the old word and must be counted.

The compare on 16 bits marks every nesting ADD and a few more, such as two
IPv6 routes that agree on their first 16 bits. A marked ADD that does not
nest only makes the DELETE wait for one more filter step, while the full
128-bit compare against ``4U`` entries would hold about 14,000 more prefix
bits in the queue of the large build. The queue is used rather than the contexts
because an ADD leaves its context at its last write response, while its
filter word may still wait behind slower commands of its tenant.

``swl_update_turn`` ORs the DELETEs that have their turn and have not yet
flipped into one request per tenant. When the tenant's fence is free, the
tenant's generation flips and every DELETE of the request is marked as
flipped in that cycle. Tenants flip independently, several in one cycle if
need be. Once no lookup of the old generation is undecided, the fence
clears and every flipped DELETE of the tenant makes its writes. A DELETE
that gets its turn while a drain runs waits for the next flip, in the cycle
after that drain has ended. A group of DELETEs therefore costs one drain,
and a DELETE waits for at most two. A DELETE that finds nothing passes its
filter step without a flip. The empty filter register and the empty
admission cycle are global, which can delay a turn by a few cycles but
never blocks it for long.

For example, take DELETE P, DELETE R, ADD Q and DELETE S of one tenant, all
on different buckets. P and R have their turn at once and share a flip and
its drain. When Q's route does not nest with S's, S has its turn as soon as
its own read is in, and shares the flip of P and R or takes the next one.
When Q's route nests with S's, S waits for Q's filter word, which follows
those of P and R and so their writes, and S flips once Q's word has landed
and the drain of P and R has ended. A DELETE right behind an ADD of the
same key waits on the bucket lock, and its turn follows the ADD's filter
step in any case.

The DELETEs of a group write after one drain, so a lookup can see them in
either order. That is harmless unless their routes nest, because only
nested routes can both match one lookup, and a lookup reads its candidate
buckets in one round. With DELETE Y = 10.1.0.0/16 ahead of DELETE X =
10.1.2.0/24, a lookup of 10.1.2.3 could find X gone and Y still there. We
keep such a pair in order at the start stage. When a DELETE starts, each
context also compares its own record against it: a live command of the
same tenant and family whose prefix agrees with the DELETE's on the shorter
of the two lengths. The hits join the bucket lock vector, so the later
DELETE reads only after the earlier command's last write response and then
flips on its own. The compare masks the 128-bit prefixes with both length
masks, once per context, between the start stage and the context's lock
register. Only the covering DELETE needs this wait. A covered DELETE ahead
(the longer route first) and a nesting ADD are caught too, because the
compare does not tell directions and kinds apart, and for the ADD the turn
waits longer anyway. Nesting commands in flight together are rare in
practice, and the cost is a read that comes later.

The fence keeps a record of tenant and generation for every lookup context
(a ``swl_ram_1r1w``, written at admission and read at the decision) and two
counters of undecided lookups per tenant. A lookup admitted in the cycle of
the flip is counted in the old generation, and a decision is taken off one
cycle late, so the wait errs on the safe side. The generation taken over by
a flip is always empty, because a flip waits until the previous one's drain
has ended.

The retirement queue must cover the life of its oldest command, from start
to response, at the rate at which commands are offered. In the small
build's ``perf_update`` commands were offered every 162 cycles, so 32
entries cover about 5,200 cycles, and in the large build every 72 cycles,
so 64 entries cover about 4,600 cycles. The small build's queue still
filled, and the large build's was full in up to 20% of the cycles, because
a DELETE at the head lived for its read, the wait for its first write
(about 2,600 cycles in the small build) and its writes. A DELETE behind an
ADD of its tenant also waited for the writes of the DELETEs ahead of that
ADD, so we doubled the queue to ``4U`` entries (128 large, 64 small), which
costs about 8,100 flops in the large build and 4,000 in the small one. The
per-tenant push and filtered counts grew by one bit. Responses stay in
global command order, which the interface fixes.

Because a DELETE waits only for the ADDs of nesting routes, the DELETE of
a replacement has its turn once its own read is in, and the queue does not
fill. The runs below are at one update per 64 lookups on the fixed seed
(``make test-one``), with the most commands held between acceptance and
response and the mean wait of a DELETE from acceptance to its first write:

.. list-table::
   :header-rows: 1

   * - test
     - build
     - offered, answered
     - most held
     - DELETE to first write, cycles
   * - ``perf_update``
     - large
     - 2,090, 2,091
     - 49
     - 1,021
   * - ``perf_update``
     - small
     - 926, 922
     - 25
     - 1,205
   * - ``perf_update_replace_one_tenant``
     - large
     - 2,229, 2,228
     - 90
     - 1,012
   * - ``perf_update_replace_one_tenant``
     - small
     - 885, 884
     - 23
     - 1,385
   * - ``perf_update_replace_spread``
     - large
     - 2,308, 2,312
     - 43
     - 767
   * - ``perf_update_replace_spread``
     - small
     - 1,006, 1,004
     - 26
     - 963

No run held ``4U`` commands in any cycle. We keep the queue at ``4U``,
because with every command in one tenant the large build held 90, more
than a queue of ``2U`` entries. There the responses wait behind the slowest
command of the tenant, since each ADD's filter word still follows the writes
of the DELETE ahead of it.

EPOCH_SWITCH at the head raises ``epoch_req_valid_o`` with its tenant one
cycle later and holds it until ``epoch_rsp_valid_i``. The response status
becomes the command's status, with step ``UpdStepSwitch`` when it is an
error. The switch is done only then, so later commands of its tenant pass
their filter step after the flip.

Timing and storage
^^^^^^^^^^^^^^^^^^

With no queueing, counted in cycles:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - command handshake
     - ``upd_rd_valid``
     - 4
   * - ``upd_data_valid``
     - AWVALID of the first write
     - 4
   * - write response
     - AWVALID of the next write
     - 4
   * - last write response
     - filter write and response TVALID
     - 5 and 7

An ADD into a free entry therefore takes one memory round trip for its
read and two for its writes, plus about 25 cycles, of which the probe
scheduler's stages are four and the read tracker's three. Any DRR wait
before the read comes on top. The write of a granted context is built in
the cycle after the grant, and finished commands reach the retirement queue
through a register, because the round-robin pick, the ``U``-way select of
the record and the byte placement do not fit one cycle together. The
filter step adds two cycles, one for the registered ready compare and one
for the filter register, and the response follows the filter handshake by
one more.

.. list-table::
   :header-rows: 1

   * - storage
     - large
     - small
   * - context records (command, progress, lock wait, retirement entries
       a DELETE waits for), flops
     - 32 x 485
     - 16 x 402
   * - retirement queue, flops
     - 128 x 159
     - 64 x 158
   * - fence records, ``swl_ram_1r1w``
     - 512 x 5
     - 256 x 3
   * - fence counters and generations, per-tenant counts and fences, failed
       counts, flops
     - 912
     - 212
   * - skid buffer, presentation sample, start stage, filter register,
       write and response queues, flops
     - about 2,850
     - about 2,800

That is about 42,000 bits in the large build and 20,000 in the small build.
The 128-bit prefix of each context and the vector of ``4U`` retirement
entries that each context keeps for a DELETE are the largest items. The
fence records are below the size at which the RAM wrapper maps to macros,
so they become flops too.

Register file
~~~~~~~~~~~~~

The register file (``swl_regs``) is an APB4 subordinate with one wait state
on every access but the ``TENANT_CTRL`` write that sets ``ENABLE`` (see
Isolation checks below). We decode the address in the setup cycle, so the
first access cycle starts from registered decode fields (region, tenant, bank,
matrix row, read-only) and from the captured write data and strobes. In the
first access cycle the read mux selects the addressed word, every refusal
condition is evaluated, and an accepted write is committed. PRDATA, PSLVERR
and PREADY are registered, so the second access cycle answers from flops.
Because the check and the commit fall in the same cycle, a datapath input
such as ``bank_busy`` or ``idle`` cannot change between them. The PRDATA,
PSLVERR and PREADY flops and the one behind ``irq_o`` have no asynchronous
clear and take zero at each edge while the internal reset is asserted,
because the APB requester and the interrupt's receiver are not reset with the
block and must see them change only at clock edges.

The decode, the refusals and the answer sit in ``swl_regs_access``, the live
tenant registers and both banks of every tenant in ``swl_regs_tenant``, the
enabling writes and epoch switches with their isolation scan in
``swl_regs_sequence``, and the read mux in ``swl_regs_read``. The top module
keeps the global registers, the hash matrix and the statistics.

Each tenant bank is a ``swl_regs_bank`` instance, two per tenant. It keeps
the written fields and, beside them, the derived values the datapath uses:
slot valid bits, the region mask and the table mask. These are computed when
their register is written, so every configuration output comes from a flop.
The window mask of the live tenant registers is kept the same way.

Setting ``TENANT_CTRL.ENABLE`` runs ``swl_regs_check`` on the addressed
tenant's window and on the bank named by its current ``ACTIVE_BANK``. The
checker compares neighbouring slots for order and tests alignment and
containment with masks, and returns one bit per ``CHECK_STATUS`` field of
the bank (bits 5:0). A region and a table that pass are aligned powers of
two, so containment reduces to a mask test and a log2 compare. Overlaps are
compared as intervals instead (``swl_regs_overlap``): two spans overlap
when each base lies below the other span's end, the end being the base plus
the size, clamped one bit above the base width. The interval compare gives
the same answer as the mask test for aligned spans and stays exact for an
unaligned one, whose bit in ``CHECK_STATUS`` would otherwise depend on
which other check it failed.

Synthesis builds adders and comparators as carry chains, and a chain as
wide as a table base (35 bits) takes about two thirds of the clock period,
so an end and a compare in one cycle do not fit. ``swl_regs_overlap``
registers both spans' bases and ends (plain additions) and compares them in
the next cycle, which costs every user of an overlap one cycle. The span
ends are then the longest paths of the register file, with 670 ps of
unbuffered slack in the large build and 554 ps in the small one, at the
price of about 6,400 flops in the large build, most of them in the banks. Each bank
also registers the overlap of its two families (``FAMILY_OVERLAP``) after
that, two cycles after its fields, so no overlap sits behind the tenant mux
of a check. The flag is settled before any check reads it, because the next
APB access has its first access cycle three cycles after a write at the
soonest, and a switch of the written tenant restarts its scan.

The guarantee check sums, over all tenants, the larger of the guarantee (the
new value for the written tenant) and the charged count, plus the shared
contexts in use. Only the ``GUARANTEE`` write and PSLVERR wait for that sum.
The global registers, the other tenant registers, the windows, the banks, the
matrix and the statistics clear each take a write enable of their own that
leaves it out. The sum itself starts from a one-hot tenant select registered
with the decode rather than from the tenant field, whose decoder drives most
of the register file. When every write still waited for the sum, that path
set the large build's synthesis estimate, with 12 ps to spare.

Error causes arrive as one-cycle pulses, ``update_err`` from the update
engine and the drain ends from the switch logic among them. Each sets its
``ERR_STATUS`` bit, and the tenant of the lowest set cause is recorded in
``ERR_TENANT``. A set and a write-1-to-clear in the same cycle leave the bit
set. ``irq_o`` is registered from the next state of ``ERR_STATUS`` and
``IRQ_MASK``.

The statistics (``swl_regs_stats``) take lookup, read and false-positive
events with a tenant and a count of 1 or 2, and stall inputs of one bit per
tenant. We decode them into a step per counter on entry and register the
steps, so the adders of the next cycle start from flops whatever the sending
unit's timing. Each counter is split at bit 32. The lower 32 bits add the
step, their carry out is registered, and the upper 16 bits add that carry a
cycle later, so no adder spans all 48 bits and the count is always the upper
half plus the pending carry, above the lower half. A clear loads the lower
half with the cycle's step and zeroes the rest, so an event of the same
cycle survives it.

Even 32 bits are too long for one carry chain at our clock, and synthesis
merges a carry-select split back into one chain. The lower half therefore
keeps a flag beside it, registered when bits 15:1 of the new count are all
ones. Bits 15:0 add the step, and bits 31:16 add the carry out of bit 15,
which is taken from the flag, bit 0 and the step instead of from the bottom
adder. For example, a count ending in 0xFFFE carries on a step of 2 but not
on a step of 1. This relies on steps of at most 2, which assertions on the
event inputs check.

The statistics read mux is split over the two cycles. The setup cycle
decodes the address into a one-hot select of the counter, registered with
the decode, and the first access cycle only ORs the selected words. In that
cycle a LO read also loads the counter's 16-bit holding register with the
selected upper half plus its pending carry, through one shared incrementer,
at the same edge that registers bits 31:0 for PRDATA, so the pair is one
snapshot. We chose one holding register per counter over one per tenant, so
that two programs reading different counters of a tenant cannot tear each
other's values. The clear is decoded from the registered address and strobes
alone, because ``commit`` carries the guarantee sum and would add it to the
path into the counters.

Epoch switches (``swl_regs_epoch``) come from the update engine as a
request held until our one-cycle response. We register the tenant, run the
isolation scan of the shadow bank, and decide in the cycle in which the scan
is done, or in the next one that is not held by the APB side. A hold is the
first access cycle of any APB access, or any cycle of an enabling write, so
every APB check and commit and every switch fall in separate cycles. The
decision uses a second ``swl_regs_check`` instance on the shadow bank, the
renumbering test, which compares the two banks' regions of each family and
their length codes slot by slot, and the cross-family test, which compares
each counting shadow region with the active bank's counting region of the
other family. The last two are registered in every cycle from the
requesting tenant, which is fixed from the request on. An accepted switch inverts ``ACTIVE_BANK`` at the end of the
decision cycle and the response follows a cycle later, for example in the
small build (``T`` = 4):

.. list-table::
   :header-rows: 1

   * - cycle
     - what happens
   * - 0
     - request seen, tenant registered
   * - 1
     - an APB access is in its first access cycle, the switch waits
   * - 2
     - scan started, shadow regions registered
   * - 3 to 6
     - span ends of tenants 0 to 3 registered, one per cycle
   * - 4 to 7
     - tenants 0 to 3 compared, one per cycle
   * - 8
     - scan done, checks pass, ``ACTIVE_BANK`` and ``DRAIN_BUSY`` change at the end of the cycle
   * - 9
     - response to the update engine
   * - 12 or later
     - old bank seen idle, ``DRAIN_BUSY`` cleared and ``DRAIN_DONE`` raised at the end of the cycle

Without APB traffic a switch is decided ``T + 3`` cycles after its request
is seen, within the ``T + 5`` that the interface allows.

The drain of a tenant remembers which bank it waits for and looks at a
registered copy of ``bank_busy`` only after a settle count of three cycles.
An admission in the flip cycle is stamped with the old bank, and it shows in
``bank_busy`` one cycle later and in our copy two cycles later, so without
the wait a drain could end under a lookup that still uses the old bank.
Drains that become ready together end one per cycle, lowest tenant first,
because ``ERR_TENANT`` can name only one.

The large build holds about 47,000 flops here: 31,000 in the configuration
banks, 8,800 in the hash matrix, 5,500 in the statistics (4,000 counter, carry
and flag bits, 1,280 holding bits, the steps and the read select) and 1,800 in
the live tenant registers. About 5,600 of them are the stored masks and slot
valid bits, which could be replaced by decoders at a small timing cost to
the consumers.

Isolation checks
^^^^^^^^^^^^^^^^

Comparing a tenant with every other tenant at once would take ``T - 1``
window compares of 34 bits and ``8 (T - 1)`` region compares in one cycle,
120 of them in the large build, each two incrementers and two comparators.
We run the compare over ``T`` cycles instead with one scanner
(``swl_regs_isolation``), shared by enabling writes and epoch switches.

The scanner has three register stages. A free-running index visits tenants
0 to ``T - 1`` in rotation and muxes one tenant per cycle into the fetch
registers: its four regions with their "has a valid slot" bits, which of
its banks it claims (the active bank while ``ENABLE`` is set, the bank
being drained while its drain is busy), its window and whether it holds it
(``ENABLE`` or a command in flight). A scan registers the tenant to check
(the *subject*) at its start, its two regions of the bank to become active
with their "has a valid slot" bits. The subject's window is registered in
every cycle from the tenant that the APB access addresses, which an
enabling write holds from its setup cycle on, so no start decision sits in
front of it. The overlap units register the span ends of the subject and
of the fetched tenant, and in each of the ``T`` cycles after that the
fetched tenant is compared with the subject, eight region pairs and one
window pair, and the results are ORed into sticky ``TENANT_REGION`` and
``TENANT_WINDOW`` flags. A scan therefore takes ``T + 1`` cycles from its
start to its done pulse.
The fetched tenant equal to the subject is skipped. Since the rotation can
be anywhere when a scan starts, the tenant to report is kept as the lowest
failing one seen so far, a 4-bit compare. The path of a compare cycle runs
from the registered span ends through one 35-bit compare into the flags,
with no mux in front. The result stays in the flags until the next
start. Windows are compared in 64-byte units, and a window below 64 bytes
counts as its whole unit, which overlaps exactly what the window would,
because every base is a multiple of 64.

An enabling ``TENANT_CTRL`` write (``ENABLE`` from 0 to 1 with the bank
unchanged and all strobes set) starts the scan in its first access cycle
and registers the configuration check bits of the bank in the same cycle.
It holds PREADY low and captures no new request until the scan is done,
then decides, commits and writes ``CHECK_STATUS`` in the done cycle, and
answers in the next one. That is access cycle ``T + 4`` (8 in the small
build, 20 in the large one) when no switch is being checked, with PREADY
and PSLVERR still from flops. An enabling write that also changes
``ACTIVE_BANK``, or has a strobe missing, is refused in the second access
cycle as before and runs no check. The
other tenants can still change during the scan through the update engine.
A drain that ends only removes a claim. A command that comes into flight
after the scan has passed its tenant adds a held window, but only for a
disabled tenant, whose commands can write nothing but filter words, and
the engine checks those against the regions of every tenant.

A switch starts the scan from its wait state in a cycle without an APB
access in its first access cycle and without an enabling write waiting or
scanning. An APB write to the switching tenant's banks or ``TENANT_CTRL``,
an enabling one included, can change the shadow bank or the claims under
the scan, so it restarts the switch. The switch then goes back to its wait
state and scans again once the write is answered. Writes to other tenants
leave it running, since a bank they claim cannot be written.

Enabling writes and switches take the scanner in the order they arrive.
An enabling write of another tenant that finds a switch scanning, or
holding its result for the decision, does not take the scanner over. It
waits with PREADY low, the switch finishes its scan and is decided, and the
write starts its own scan in the cycle after the decision, when the flip
already shows in the claims. The switch may be decided while the write
waits, because the write has not been checked yet and takes effect only at
its answer. A switch is still never decided in the first access cycle of
an APB access. We keep the hold on the scan start apart from the hold on
the decision to avoid a deadlock. A waiting write holds only the start, and
a write whose scan runs holds both. A switch that arrives while a write is
checked therefore starts its scan in the cycle of the write's PREADY.

For example, in the small build (``T = 4``) a switch whose scan started in
the setup cycle of an enabling write is decided in access cycle 6. The
write starts its scan in cycle 7, is decided in cycle 13 and is answered in
cycle 14. That is the latest case, ``2T + 6``, within the ``2T + 8`` that
the interface allows. Software that repeats a refused enabling write back
to back delays a switch of another tenant by at most one write's check,
because the switch's scan starts in the PREADY cycle of that write and the
next enabling write finds it running. Note that this does not hold for the
switching tenant's own ``TENANT_CTRL``. Repeated writes there, enabling
ones included, keep restarting its switch.

.. list-table:: ``CHECK_STATUS`` updates
   :header-rows: 1

   * - event
     - bits written
   * - enabling write refused by a check
     - bank checks 5:0, ``TENANT_REGION``, ``TENANT_WINDOW``, tenant, lowest
       other tenant, ``SWITCH`` clear
   * - switch refused with ``UpdErrConfig``
     - bank checks 5:0, ``SHADOW_LENGTHS``, ``CROSS_FAMILY``,
       ``TENANT_REGION``, tenant, lowest other tenant, ``SWITCH`` set
   * - switch refused with ``UpdErrDrainBusy``, or any write or switch that
       passes
     - none

The window registers of a tenant are refused while its "command in flight"
bit from the update engine is set, so the window that a command was checked
against at its start is the one its overflow pointers are checked against
later. The checks add about 270 flops to the register file in the large
build (fetch registers, subject, scan counter and flags, ``CHECK_STATUS``,
a flag per bank), eight 13-bit and one 35-bit interval compare in the
scanner and two per bank. The engine adds ``T`` hit flops and ``T``
in-flight counters of 7 bits (6 in the small build), each with a
registered flag.

Both builds were synthesized with these checks at the slow corner. With
ideal clocks and before any repair, the new logic has no path among the
300 worst of the large build, which all miss by more than 400 ps, and the
worst (-984 ps) stays in priority select. In the small build one bank's
family-overlap flag misses by 93 ps, and the worst path (-300 ps) is in the
probe scheduler. Synthesis's estimate of
the layout meets 3,125 ps in both builds, with 61 ps (large) and 67 ps
(small) to spare, and names the enabling write's check of the addressed
bank as the latest path of the large build. Between runs with small RTL
changes elsewhere, the same register file paths moved by up to 300 ps.

Timing and layout
-----------------

Constraints
~~~~~~~~~~~

The block has one clock, ``clk_i``, at 3,125 ps with 50 ps of uncertainty.
Every other port has a maximum and a minimum delay: the partner takes up to
900 ps of the period on its side and holds its values for at least 50 ps.
The one exception is a false path from ``rst_ni``, because the reset is
asserted asynchronously and released through the reset synchronizer, so the
port has no timing relation to the clock. Synthesis and layout read the same
constraints.

Synthesis
~~~~~~~~~

Synthesis runs at the ASAP7 slow corner with RVT cells and leaves out the
cells that the layout platform bars. Registers keep the polarity of the
source, so that the equivalence checker can pair them. ``make synth`` gives
two figures for each build. The first is synthesis's own timing, which
includes its estimate of the layout (wires, clock tree and port buffers).
The second is the worst slack of its path report, labelled unbuffered,
because that report takes ideal clocks and wires by fan-out before any
buffering. A wide net there shows a delay that layout never leaves, so the
unbuffered figure can be far below the estimate.

Every build meets the clock by both figures. Three paths of the large build
were restructured for this, each by forming its result ahead of a late
select rather than behind it:

- The guarantee check of the register file gates only the ``GUARANTEE``
  write and PSLVERR (see Register file).
- The probe scheduler's lists form their next state once for a pop and once
  without, and the pop from the grant only selects.
- The deficit round robin forms the four deficits of gain and grant, and
  the round start and the grant only select.

Margins move by tens to a hundred picoseconds between runs after RTL
changes elsewhere, even on paths that the change left as they were, because
synthesis restructures the whole block each time.

The figures below are from ``make synth`` at commit cfdcdaf, whose RTL the
later commits keep. The area includes the memory macros.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - registers
     - area (um2)
     - estimate
     - unbuffered
   * - large
     - 739,406
     - 133,351
     - 479,569
     - +57 ps
     - +148 ps
   * - small
     - 311,103
     - 60,426
     - 97,960
     - +18 ps
     - +272 ps
   * - reduced
     - 245,834
     - 52,939
     - 45,254
     - +436 ps
     - +564 ps

In the large build the latest path by the estimate runs inside the register
file's epoch sequencer, in the small build from admission into the hash
unit, and in the reduced build inside the update contexts. The worst
unbuffered paths of the large and reduced builds are in the update
contexts.

The reduced build
~~~~~~~~~~~~~~~~~

The reduced build is the one that is laid out. It keeps every unit and both
kinds of memory macro, at the smallest sizes that the RTL takes:

- Eight banks fill the 32-bit word of slot lengths in the register file.
- Sixteen update contexts give the update arbiter its two groups of eight.
- 128 contexts and 128 reads make the probe scheduler's key store and the
  read tracker's slot table deep enough for the register file macro. With
  64, the key store alone would be 8,192 bits of flops.
- 256 words per bank fill one RAM macro, and the budget equals the bank
  count, as in the other builds.

.. list-table::
   :header-rows: 1

   * - arrays
     - macro
     - count
   * - filter banks
     - ``fakeram_256x64``
     - 8
   * - key store (2), slot table (3), first beats, link of the overflow
       list, round store, context state, completion records and results
     - ``fakeregfile_128x64``
     - 11

It synthesizes to 245,834 cells with 52,939 registers (``make synth`` at
cfdcdaf), which is far above the 40,000 cells we aimed for. Much of the block does not shrink with
the build: the H3 matrix alone is 8,768 flops, and keys are 128 bits wide in
every unit. In a synthesis run that kept the units apart, the register file
(about 52,000 cells), the update engine (43,000) and the hash unit (41,000)
were the largest parts.

Layout
~~~~~~

``make pnr`` runs the stock OpenROAD flow scripts on ASAP7 with the router in
place of OpenROAD, starting from the synthesized netlist. Setup and hold are
checked at the WC corner (SS, 0.63 V, 100 C) and at the BC corner (FF,
0.77 V, 0 C). The floorplan fills the core to 50 %, placement aims at a
density of 0.6, and the macros have a halo of 2 um. Three settings need
care:

- The reset net has no buffer tree until placement builds one, so the
  floorplan's repair times data pins only. Recovery and removal are timed
  from placement on.
- The PDK's view of the register file macro leaves 0.1 um of M4 free at its
  sides, where the power stripes end 24 nm from the signal pins. The router
  drew pin wires into that strip and left about 1,170 spacing violations
  there, so we generate a view whose M4 obstruction covers the whole macro,
  as the RAM macro's view does.
- Hold is repaired on global route wires with 12 ps to spare, because the
  routed wires take a few picoseconds off the macros' write data at the BC
  corner. They took about 6 ps in the reduced build, and with 20 ps the
  repair reached its buffer limit with endpoints still short.

The 50 ps of clock uncertainty apply to hold as well as to setup. Most
register-to-register paths of the block are a gate or two long, so the hold
repair of the reduced build inserts about 50,000 buffers after the clock
tree and again after global route.

Results
~~~~~~~

The reduced build was laid out by ``make pnr`` at commit cfdcdaf.

.. list-table::
   :header-rows: 1

   * - figure
     - result
   * - worst setup and hold slack, WC
     - +480.3 ps setup, +39.8 ps hold
   * - worst setup and hold slack, BC
     - +915.0 ps setup, +5.2 ps hold
   * - routing
     - every net routed (354,717), no DRC violation
   * - cells
     - 359,329 standard cells
   * - area
     - 54,302 um2 of cells (8,708 um2 of macros) in a core of 90,810 um2,
       59.8 %
   * - run time
     - 347 s on three cores, with other jobs on the machine

The estimate of synthesis is 44 ps short of the routed setup slack at the
WC corner, because synthesis trades spare time for area and the router's
repair buys some of it back. Hold at the BC corner is met with 5.2 ps to
spare.

The small build was laid out once, by ``make pnr PNR_BUILD=small`` at commit
b9caa9b with the settings of the reduced build. The router took it whole:

.. list-table::
   :header-rows: 1

   * - figure
     - result
   * - worst setup and hold slack, WC
     - +181.7 ps setup, +33.0 ps hold
   * - worst setup and hold slack, BC
     - +794.5 ps setup, -5.9 ps hold (about 20 endpoints short, -38.5 ps in all)
   * - routing
     - every net routed (523,980), no DRC violation
   * - cells
     - 526,724 standard cells
   * - area
     - 116,886 um2 of cells (52,808 um2 of macros) in a core of 197,605 um2,
       59.2 %
   * - run time
     - 1,500 s on two cores, with other jobs on the machine

Hold at the BC corner is missed. The short endpoints are registers of the
Bloom unit fed by one or two gates from the hash unit, the write data of its
RAM macros, and a few registers of the hash unit, probe scheduler, admission
and update engine. The hold repair reached its buffer limit both after the
clock tree and after global route, with about 73,000 buffers inserted in the
second step, so these endpoints never got their margin. The limit is a
share of the design's instances and is not among the flow's settings. A
smaller hold uncertainty or a higher buffer limit would be the next things
to try, and neither has been run. This build's netlist is from before the
last change to the update engine.

The large build has not been laid out, so its timing rests on the synthesis
estimate. The only DRC is the router's own check, since the PDK has no
sign-off deck for ASAP7 beyond the flow's. Power and IR drop were not looked
at.

Equivalence and gate-level simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence checker compares the reduced build's netlists with a
reference that synthesis builds from the RTL, using the inner stages of the
synthesis run as hints. Registers need not pair one to one. The checker's
control rule is off, since it finds no partner for the last stage of the
reset synchronizer, and a script checks instead that every clear and preset
pin reaches the reset port, a tie cell or the synchronizer through buffers
and inverters alone. Tap, filler and decap cells are left out of the routed
netlist.

Gate-level simulation runs the top-level ``random`` test on the synthesized
netlist with the ASAP7 cell models. A second run starts with every register
unknown, holds reset for eight cycles and checks that the 12 control outputs
are known in each of the 32 cycles after it. Both run without cell timing.

.. list-table::
   :header-rows: 1

   * - check
     - result
     - measured by
   * - synthesized netlist (245,834 cells) against the RTL
     - equivalent, 165 s
     - ``make equivalence``
   * - routed netlist (349,179 cells without tap, filler and decap cells)
       against the RTL
     - equivalent, 161 s
     - ``make equivalence``
   * - clear and preset pins of each netlist
     - 37,550 pins, 2 from ``rst_ni``, 18,773 from the synchronizer and
       18,775 tied, none through logic
     - ``make equivalence``
   * - ``random`` on the synthesized netlist
     - 63,733 checks passed, none failed, 11 s
     - ``make gls``
   * - start from X
     - 12 controls known over 32 cycles after reset, none unknown, 2 s
     - ``make gls``

Every check in the table ran on the netlists of commit cfdcdaf (the layout
above).
