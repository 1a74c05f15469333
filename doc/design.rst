Swellendam-LPM microarchitecture
================================

This document describes how the block is built inside: the units, the
records that pass between them, their pipeline stages and the cycle budgets
that they share. What is seen at the ports is specified in the interface
specification (``doc/interface.rst``).

Overview
--------

A lookup enters its tenant's ingress queue in admission, takes a context,
and is stamped with the tenant's active configuration bank. The hash unit
computes the filter word and three bit positions of every active slot, and
the Bloom unit reads one word from every bank and forms the candidate vector.
Priority select splits the candidates into rounds and hands each round to the
probe scheduler, which issues one bucket read per cycle under deficit round
robin. The read tracker receives the buckets, compares them against the
stored masked key and reports one final outcome per requested candidate.
Priority select decides the lookup and completion sends the result in tenant
order once the tenant has a credit.

.. code-block:: text

   lookup ──► admission ──► hash ──► bloom ──► prio_select ──► probe_sched ──► AR
                  ▲  │                            ▲   │  ▲          ▲
       releases ──┘  └──► completion ◄── decision ┘   │  │ issue    │ overflow hops
                            │                         │  └──────────┤
   result ◄─────────────────┘            outcome ◄── read_tracker ◄─┴──── R

Every unit takes the build record ``Cfg`` from ``swl_lpm_pkg``. Records
between units are packed structs of that package, sized for the large build;
in the small build the upper bits of identifiers are zero.

Inter-unit contracts
--------------------

Admitted lookup (``adm_valid``, ``lookup_t``)
   Admission broadcasts each admitted lookup for one cycle. The hash unit
   starts on it, completion appends the context to the tenant's order list and
   stores the tag, and the probe scheduler writes the key into its key store
   at the context's address. Tenant, family and bank reach the scheduler with
   each round. There is no backpressure.

Bubble requests (``hold_req``)
   The front pipeline never stalls. A unit that needs a cycle without a
   lookup at its stage (Bloom for a filter write, priority select for a
   further round) pulses its ``hold_req`` bit once per cycle wanted.
   Admission keeps a count of requested bubbles and leaves one admission slot
   empty for each. Any empty cycle pays a bubble, whatever its cause. A unit
   takes the first empty cycle that reaches it, so one bubble can serve a
   filter write and then a round request as it passes.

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
   order. The scheduler holds ``round_ready`` high after reset. Priority
   select queues rounds only while it waits for a bubble, and it can absorb
   a drop of a few cycles.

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
   always takes it; its storage is indexed by slot, so it cannot overflow.

Outcomes (``outcome_t``)
   Exactly one final outcome per requested candidate: HIT with the entry's
   length and next hop, MISS, or ERROR (read error response on any beat of
   the primary or overflow read, or an overflow pointer outside the window).
   A primary that hops reports nothing until its overflow read returns. The
   slot is freed in the cycle of the final outcome. Outcomes are reported
   whether or not the lookup is already decided.

Decisions (``decision_t``)
   One per admitted lookup. Status is HIT, ERROR, or DEFAULT meaning no
   match; completion turns DEFAULT into MISS when the lookup's bank has no
   default route. Length and next hop are those of the hit, otherwise zero.

Sent (``sent_valid``, ``sent_ctx``)
   Pulsed in the cycle of the result handshake.

Releases (``release_valid[1:0]``)
   Priority select releases a context when its result has been sent and
   every requested candidate has its final outcome. Two releases can happen
   in one cycle (one found from the sent pulse, one from an outcome); they
   never name the same context, and every admitted context is released
   exactly once.

Read-data to the update engine (``update_data_t``)
   The whole bucket with the error flag, once its last beat has arrived.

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
     - 2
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
     - 4
   * - last R beat
     - ``outcome_valid``
     - 3
   * - ``outcome_valid``
     - ``decision_valid``
     - 2
   * - ``decision_valid``
     - result TVALID
     - 3

This gives 12 cycles from request to AR and 8 from the last needed R beat to
the result, which leaves 4 of the 24 allowed by the latency target for
arbitration.

Deficit round robin
-------------------

The scheduler arbitrates read beats between the ``T`` tenants and the update
engine. A participant is backlogged while it has a queued read. Its
quantum is its weight (a weight of zero counts as one) and each read costs
``beats_per_bucket``. The round-robin pointer stays on a participant while
its deficit covers a read. When it does not, or the participant has nothing
queued, the pointer moves to the next backlogged participant whose deficit
covers a read once its quantum is added, and every backlogged participant it
passes gains its quantum, so a move of any length takes one cycle. A primary
can be issued only when a tracker slot is free, and an overflow hop needs
none. When the participant under the pointer waits only for a slot, the
pointer waits with it and the cycle goes to a spare grant: a participant with
an overflow hop, or one that may still borrow, is served in round-robin order
and charged its beats. In the small build the slot pool is empty most of the
time at full load, and moving the pointer past a tenant that waits for a slot
cost that tenant up to a quarter of its share.

A participant that turns backlogged after being idle is served ahead of the
pointer until it has issued the reads queued at that moment, and its deficit
may fall to ``-B_MAX`` reads' worth of beats. A participant that empties
loses a positive deficit and keeps a negative one. Each time the pointer
wraps past participant 0, every idle participant with a negative deficit
gains its quantum, up to zero, and when no participant is backlogged every
negative deficit is cleared. Without that repayment a lightly loaded tenant
would collect debt one read at a time until it could no longer be served
early.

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
