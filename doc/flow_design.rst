Swellendam flow table microarchitecture
=======================================

This document describes how the flow table is built. What is seen at the
ports and registers is specified in the flow table interface specification,
and this document does not repeat it.

The block is one pipeline of single slots. In every cycle admission sends at
most one slot into it: a lookup, or a pass or a write of the command engine.
The hash unit adds the four candidate indices, and the table reads or writes
all four way RAMs in its RAM stage, in slot order. Lookup results go to
completion, which returns them in tenant order under credits. Pass results go
back to the command engine, which decides every command from them and sends
its writes down the same pipeline. Hit marks and the age operations of writes
go to the age unit, whose sweeper finds idle entries and asks the command
engine to remove them. Nothing after admission can stall, so every output of
the table leaves a fixed number of cycles after its slot entered.

.. code-block:: text

    lookups --> admission --> hash --> table --+--> completion --> results
                   ^                           |
                   | passes, writes            +--> command engine --> responses
                   +---------------------------+         |    ^
                                               |         |    | removals
                                               +--> age unit -+--> events

A lookup with no queueing takes ten cycles from its request handshake to
result TVALID: two through the ingress queue and admission's pipeline
register, two in the hash unit, four in the table, and two through
completion.

Admission and completion
------------------------

Admission decides which slot enters the pipeline in each cycle, a lookup or
one of the command engine's passes and writes. Completion holds lookup results
until their tenant has a credit and the result stream is free, and returns
each result buffer entry to admission when its result is handed over.

Ingress queues
~~~~~~~~~~~~~~

Every tenant has an ingress queue of four lookups (tag and key). The queues
are ``swl_ingress_queues``, one ``swl_fifo`` per tenant, shared with the LPM
engine's admission, which adds a bypass of an empty queue that the flow table
does not have. A lookup therefore always spends at least one cycle in its
queue before it can be picked.
``s_lookup_tready_o`` looks only at the queue of the tenant named by the
offered request, so a tenant with a full queue holds up the stream until its
queue drains, and a sender that wants to avoid that watches
``ingress_space_o``. Bit ``t`` is set while tenant ``t`` has at most two
lookups queued. A request naming a tenant of ``T`` or above (small build only)
is accepted and dropped, and ``bad_tenant_o`` is asserted in its handshake
cycle.

Result buffer quotas
~~~~~~~~~~~~~~~~~~~~

A lookup charges one result buffer entry to its tenant when it enters the
pipeline, and the entry is released when its result handshakes. Admission
keeps ``in_use[t]`` per tenant and a total. Tenant ``t`` may be charged when
``in_use[t] < G[t]``, or when ``in_use[t] < G[t] + S[t]`` and
``shared_in_use < B - sum(G)``, where ``shared_in_use`` is the sum over
tenants of ``max(0, in_use[t] - G[t])``. For example, in the large build with
``G = 8`` and ``S = 256`` for every tenant, a tenant that is alone can hold
``8 + (256 - 16 x 8) = 136`` entries, and the other tenants still find their
eight guaranteed entries free.

We evaluate the rule a cycle ahead. At the end of each cycle we form, for
every tenant, whether it can be charged in the next cycle, once for each
outcome of the current pick (the tenant charged or not, and the charge taken
from the shared pool or not). The pick then only selects among these flags, so
the quota sums are never on the path from the queue flops to the arbiter, and
every charge still follows the rule on the counters of its own cycle. Lookups of disabled tenants are
charged like any other and leave with ``disabled`` set.

Two cases need care:

* The quota values are registered together with their sums (``B - sum(G)``
  and ``G[t] + S[t]``), so the flags are formed from flops alone. A change of
  any ``GUARANTEED`` or ``SHARED`` value therefore blocks lookups for two
  cycles, because the flags used in them were formed from the old values. A
  blocked lookup still keeps its turn from the command side, which keeps the
  compare of the quota values off ``cmd_slot_ready_o``.
* No lookup is charged while ``B`` entries are in use. The ``QUOTA`` write
  check reads ``in_use_o``, which does not yet show a charge made in the same
  cycle, and this limit keeps such a race from overfilling the buffer.

Releases from completion are registered before they are counted, so an entry
can be charged again two cycles after the handshake of its result.

Tenant pick and slot split
~~~~~~~~~~~~~~~~~~~~~~~~~~

Two arbiters decide each slot. A round-robin arbiter (``swl_rr_arb``) picks one
tenant among those with a queued lookup and a chargeable entry. The lookup side
and the command side then share the slots by deficit round robin, in which
every slot costs one. The side whose turn it is has the slot whenever it has
something to send, and the other side takes every slot it leaves, so no slot
goes empty while either side could use it.

Each side has a signed deficit. A turn starts by adding the side's weight
(``LOOKUP_WEIGHT`` or ``CMD_WEIGHT``, a weight of 0 acts as 1) to its
deficit, and every slot a side sends is taken from its own deficit, whether
it is that side's turn or not. The turn moves to the other side only when
the deficit of the side whose turn it is reaches zero, or when that side is
idle and the other is not. A side that took slots in the other's turn
therefore starts its next turn in debt and pays them back. If its deficit is
still zero or below once its weight is added, it is passed over and the other
side starts a new turn at once. An idle side loses what was left of its turn
but keeps its debt. A deficit never falls below -256, one turn of the largest
weight. A side is only that far in debt when the other side could not use
the slots it took, so the rest is forgiven.

The two sides are idle as follows:

* The lookup side is idle when no tenant has a queued lookup that it may
  charge.
* The command side is idle when the engine reports ``idle_o`` (the signal
  behind ``STATUS.CMD_IDLE``: no command accepted and not yet committed, no
  removal under way, no event waiting, no write in its outbox and no search)
  and offers no slot. The engine leaves gaps in its slot stream while it
  waits for pass results, and such a gap does not end a command turn. The
  sweeper's removals count as command work, since they come through the
  engine.

Only the lookup side ever runs into debt. The command side sends in a
lookup turn only when the lookup side is idle, which ends that turn, so the
slot counts as the first of the command turn.

For example, take weights of 128 and 128 with both sides busy and an engine
that can send in two cycles of three, as it does with UPDATEs that miss. A
command turn sends 128 command slots over 192 cycles and lookups take the 64
gaps. The next lookup turn starts at 128 - 64 = 64, so every 256 cycles carry
128 command slots, half of them. In general the command side gets
``CMD_WEIGHT / (LOOKUP_WEIGHT + CMD_WEIGHT)`` of the slots, or every slot it
can use if that is less, and lookups get the rest. With the reset weights (15
and 1) the pipeline carries 15 lookups for every command slot, and the lookup
rate falls by exactly the update share of 1/16.

While ``drain_req_i`` is high no lookup is sent, and a command write is held
back too, since its age operation would take the age RAM write port that the
drain is meant to free. A command pass may use the slot. A drain cycle is
outside the split, so the turn and both deficits stay as they were and the
pass is not charged, because no lookup could have had the slot. Nothing is
accepted and nothing is sent until ``ready_i`` is high.

A quota change blocks lookups for two cycles (see Result buffer quotas), and
a blocked lookup keeps its turn. When it is the lookup side's turn, nobody
sends in those cycles, and the turn and the slots left in it stay as they
were, as in a drain cycle. If the turn were reloaded there instead, every
``QUOTA`` write would start the lookup turn over, and frequent writes could
hold a waiting command slot back for as long as they went on. With both sides
busy, a command slot is therefore taken after at most ``LOOKUP_WEIGHT``
cycles of waiting (a weight of 0 acts as 1), not counting drain cycles and
the two blocked cycles of each quota change.

Result buffer and lists
~~~~~~~~~~~~~~~~~~~~~~~

Completion keeps each tenant's results in two parts. The oldest results sit in
a front of three flop entries per tenant. The rest form a linked list in one
result RAM of ``B`` entries behind ``swl_ram_1r1w`` (tag, status and action,
66 bits). Entries come from a ``swl_free_list``, and each tenant has a head, a
tail and a count, with the next pointers in a flop array of ``B`` entries.

A result whose tenant has an empty list and a front with room is written
straight into the front. Otherwise it is appended to the list. A refill
arbiter (round robin) picks one tenant a cycle whose list is not empty and
whose front has room, reads the list head from the RAM and frees the entry,
and the data lands in the front slot reserved for it one cycle later. Front
slots are reserved in order when the refill is issued, so a result that
arrives while a refill is in flight goes in behind it.

Three front entries are needed for one result a cycle from a long list. A pop
reaches the refill arbiter a cycle later and the RAM returns the entry a cycle
after that, so two other results must be ready in the meantime. The fronts
cost ``3 x T x 66`` flops (3,168 in the large build).

Output and credits
~~~~~~~~~~~~~~~~~~

Each cycle a round-robin arbiter picks one tenant whose front head is present
and whose credit counter exceeds the number of its results already chosen and
not yet sent. The chosen result goes into a two-entry skid buffer
(``swl_skid``), which drives ``m_result_tdata_o`` and holds it until TREADY. A
tenant can have at most two results in the skid, so we keep a flag per tenant
for each of the values 0, 1 and 2 that tells whether the counter exceeds it,
and readiness is read from flops alone. The pick waits only while the skid
holds two results. For the tenant of a credit transfer, the new flags come
from the two low bits of the counter and of the transfer and from whether
either has a higher bit set, so the transfer reaches them without the
counter's adder.

A credit transfer is counted in its own cycle, together with a result
handshake of the same tenant, and the sum saturates at 65,535 with a pulse on
``credit_overflow_o``. For example, a counter at 65,535 that gets a transfer of
one in the cycle of a handshake stays at 65,535 without an overflow. Every
handshake asserts ``release_valid_o`` with the result's tenant.
``credit_stall_o[t]`` is high while tenant ``t`` has a result in the buffer
that is not yet chosen and every credit is taken by results already chosen.

Status outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - unit
     - meaning
   * - ``in_use_o[t]``
     - admission
     - entries charged to tenant ``t``, a release counted two cycles after
       its handshake
   * - ``shared_in_use_o``
     - admission
     - ``sum over t of max(0, in_use[t] - G[t])`` for the ``in_use_o`` of
       the same cycle
   * - ``lookup_o``, ``lookup_tenant_o``
     - admission
     - a lookup is on ``pipe_o`` in this cycle
   * - ``bad_tenant_o``
     - admission
     - a request naming a tenant of ``T`` or above handshakes in this cycle
   * - ``credits_o[t]``
     - completion
     - tenant ``t``'s credit counter
   * - ``credit_stall_o[t]``
     - completion
     - tenant ``t`` has a result not yet chosen and no credit left for it
   * - ``credit_overflow_o``, ``credit_overflow_tenant_o``
     - completion
     - a counter saturated in the previous cycle
   * - ``release_valid_o``, ``release_tenant_o``
     - completion
     - a result handshakes in this cycle

Latency
~~~~~~~

With no queueing, quota and credit available and TREADY high:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - request handshake
     - ``pipe_valid_o``
     - 2
   * - ``result_valid_i``
     - ``m_result_tvalid_o``
     - 2
   * - result handshake
     - entry chargeable again in admission
     - 2
   * - credit transfer
     - result of that tenant chosen
     - 1

A request is written into its queue at the handshake, the tenant pick and the
slot split take the next cycle, and the slot register drives ``pipe_o``. A
result is written into its front on arrival, the output pick takes the next
cycle, and the skid drives TVALID. Hashing and the table take the remaining
cycles of the 12-cycle budget.

Unit testbenches
~~~~~~~~~~~~~~~~

The completion testbench sends results in pipeline order with random tenants,
TREADY and credits, and compares the stream against a queue per tenant and the
counters against a credit model. The admission testbench drives lookups,
command slots, drain requests, releases and quota changes under traffic. It
checks every charge against the quota rule, checks that no slot is left empty
when a lookup or a command could have gone, and measures the slot shares.
The shares are also measured with a command side that can send in only two
cycles of three, and there the command share must come within 5% of the
weights' share, or of the two thirds it can use if that is less. With both
sides busy the testbench also writes a new quota every 2 to
``2 x LOOKUP_WEIGHT + 4`` cycles and checks the command slot's wait against
the bound of Tenant pick and slot split. Both run in ``make flow-unit-test``.

.. list-table::
   :header-rows: 1

   * - check
     - target
     - large build
     - small build
   * - ``result_valid_i`` to TVALID
     - 2 cycles
     - 2
     - 2
   * - results a cycle, one tenant, from a full list
     - 1
     - 1
     - 1
   * - request handshake to ``pipe_valid_o``
     - 2 cycles
     - 2
     - 2
   * - lookups a cycle, no commands
     - 1
     - 1
     - 1
   * - lookup slots of 4,000, weights 15 and 1, both sides busy
     - 3,750
     - 3,750
     - 3,750
   * - longest command slot wait outside quota blocks, weights 15 and 1,
       7 and 2, 3 and 1, 400 quota changes each
     - ``LOOKUP_WEIGHT``
     - 15, 7, 3
     - 15, 7, 3

Hash, way RAMs and register file
--------------------------------

Every slot that admission sends takes the same path through the hash unit
and the table, one slot a cycle and with no backpressure, so its outputs
leave a fixed number of cycles after it entered. A lookup's result reaches
completion six cycles after ``pipe_valid``. The table below counts cycles
from the one in which admission raises ``pipe_valid``.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - stage
     - work
   * - 0
     - ``swl_flow_hash``
     - group sums
     - XOR of the matrix rows of each group of 36 input bits, per way
   * - 1
     - ``swl_flow_hash``
     - final sums
     - XOR of the nine group sums, four candidate indices
   * - 2
     - ``swl_flow_table``
     - request
     - RAM controls of the four ways from the slot kind, registered
   * - 3
     - ``swl_flow_table``
     - RAM
     - the slot's one access of the way RAMs, at the end of the cycle
   * - 4
     - ``swl_flow_table``
     - compare
     - read data against tenant, valid bit and ten 32-bit parts of the key
   * - 5
     - ``swl_flow_table``
     - select
     - lowest matching way, result, pass and age request registered
   * - 6
     - completion, command engine, age unit
     -
     - ``result_valid``, ``pass_valid`` and ``age_valid`` are high

Hashing
~~~~~~~

The hash input is ``{tenant, key}``, 324 bits, with the key in bits 319:0.
Output bit ``b`` of way ``w`` is the XOR of bit ``b`` of every row ``i`` of
matrix ``w`` for which input bit ``i`` is set. We split the 324 rows into nine
groups of 36. The first stage forms the sum of each group for each way and
registers 9 x 4 x ``IdxW`` bits, the second XORs the nine sums. Each input
bit fans out to 48 gates (four ways of 12 bits), and each stage holds about
half of the XOR tree, which leaves room for the buffering of that fan-out.

The matrices live in flops in the register file (4 x 324 x ``IdxW``, 15,552
flops in the large build and 12,960 in the small one) and reach the hash
unit directly. They change only while every tenant is disabled, the table is
empty and the command engine is idle, so a slot is never hashed with two
matrices. Every slot kind goes through the hash unit. The table ignores the
indices of a pass by location and of a write, which name their slot in
``slot.index``.

Way RAMs and the table stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each way is one ``swl_ram_1rw`` of ``D`` x 384 bits, and a word holds one
slot: key in bits 319:0, action in 367:320, tenant in 371:368, valid in 372
and zeros above. Synthesis maps a way to 256 x 64 macros, 16 rows of six in
the large build (96 macros per way, 384 in all) and four rows of six in the
small one (24 per way, 96 in all).

In the request stage we decode the slot kind into the controls of the four
RAMs and register them, so the address fan-out to a way's macros starts
from flops.

.. list-table::
   :header-rows: 1

   * - slot
     - RAM access
   * - lookup, enabled tenant
     - read all four ways, way ``w`` at ``index[w]``
   * - lookup, disabled tenant
     - none, the result is DISABLED
   * - pass by key
     - read all four ways, way ``w`` at ``index[w]``
   * - pass by location
     - read all four ways at ``slot.index``
   * - write
     - write way ``slot.way`` at ``slot.index`` with
       ``{write_valid, tenant, action, key}``, or all zero when
       ``write_valid`` is low

Every access happens in the RAM stage in slot order, so a lookup sees the
table as it stands between two writes.

The read data leaves the macros late in the cycle, behind the row select of
the RAM wrapper. In the compare stage we therefore only compare tenant, valid
bit and ten 32-bit parts of the key per way and register those 12 bits per
way beside the four entries. The select stage ANDs them into ``match[w]``,
takes the lowest matching way and registers the three outputs. For example,
when a move has left one key in ways 1 and 3 for a few cycles, a lookup of
that key hits in way 1, returns way 1's action and marks slot
``(1, index[1])`` in the age RAM. Both slots hold the same action, so the
choice does not change the result.

.. list-table::
   :header-rows: 1

   * - output
     - issued for
     - content
   * - ``result``
     - every lookup
     - tenant, tag, status, action (zero unless HIT)
   * - ``pass``
     - every pass
     - pass tag, kind, tenant, key, the four indices read, the four entries
       and ``match``
   * - ``age``
     - every lookup HIT and every write
     - ``AgeMark`` with the hit way and its index, or the write's own age
       operation with its way, index and source slot

A pass by location compares against the tenant and key that the slot
carries, like any other pass. The command engine reads the entries and
ignores ``match`` for that kind.

Initialization
~~~~~~~~~~~~~~

RAM contents are not reset. After reset a counter walks the ``D`` indices
and writes zero into all four ways at once through the request stage, which
takes ``D`` cycles (4,096 or 1,024). ``init_done`` then rises and stays high
until the next reset. Admission sends nothing before the block is ready, and
an assertion checks that no slot arrives during clearing. The pipeline's
valid flops are reset, so a reset under traffic drops every slot in flight,
and the clearing runs again.

Register file
~~~~~~~~~~~~~

``swl_flow_regs`` decodes the address in the APB setup cycle into an area,
a tenant, a way and a row, and hands a counter number to the statistics unit
so that it can register its one-hot select in the same cycle.

.. list-table::
   :header-rows: 1

   * - area
     - addresses
     - decoded into
   * - global
     - 0x0000 to 0x0024, and 0x00C0
     - offset
   * - global counters
     - 0x0040 to 0x0087
     - counter ``8 T + k``, LO or HI
   * - tenant
     - 0x0400 + 0x20 ``t``, offsets 0x00 to 0x14
     - tenant, offset
   * - matrix
     - 0x1000 + 0x800 ``w`` + 4 ``i``, ``i`` below 324
     - way, row
   * - statistics
     - 0x8000 + 0x80 ``t``, offsets 0x00 to 0x40
     - counter ``8 t + k``, LO or HI, or the tenant's ``STAT_CLEAR``

Any other address, including one that names a tenant past ``T``, decodes to
no area and is answered with PSLVERR. In the first access cycle it checks the access, commits a write and
picks the read word. PREADY, PRDATA and PSLVERR come from flops in the second
access cycle. While ``ready`` is low the first access cycle waits, so PREADY
stays low. An access whose setup cycle fell into reset is captured in its
first access cycle and ends one cycle later. The PREADY, PRDATA and PSLVERR
flops and the one behind ``irq_o`` have no asynchronous clear and take zero
at each edge while the internal reset is asserted, because the APB requester
and the interrupt's receiver are not reset with the block and must see them
change only at clock edges.

The checks that can refuse a write are made in the first access cycle with
the state of that cycle. Each area has a write enable of its own that holds
only its own refusal, so the quota sum and the matrix check do not reach the
other registers or the counters. A matrix write needs every ``TENANT_CTRL.ENABLE``
clear and ``table_empty`` and ``cmd_idle`` set, and when it is accepted,
``matrix_write`` is high in that same cycle so the command intake takes
nothing. A ``QUOTA`` write sums ``max(GUARANTEED[u], in_use[u])`` over the
tenants, with the new value for the tenant written, and compares the sum
with ``B``.

The statistics live in ``swl_flow_regs_stats``: eight counters per tenant
and nine global ones (137 in the large build, 41 in the small one). Events
are decoded per counter and registered, and each counter is two 24-bit
halves. The upper half counts when a registered flag says that the lower half
is about to wrap, so the value is exact at every cycle and no carry chain is
longer than 24 bits. A counter therefore shows an event two cycles after it.
A counter clear is registered too and lands together with the event of the
clear's first access cycle, which is then the first one counted. Keeping the
APB decode one flop away from the 137 counters is worth the cycle. A LO read copies bits 47:32 of its counter
into that counter's 16-bit holding register, which the HI read returns.

``ENTRIES`` is summed from the per-tenant counts over two cycles, in groups
of four tenants, and lags them by two cycles.

Command engine
--------------

The command engine (``swl_flow_cmd``) takes INSERT, UPDATE and DELETE
commands and the sweeper's removals, reads the table through passes in the
shared pipeline, decides each command in order and hands its writes to the
pipeline. It never reads a RAM itself. Everything it knows about the table
comes back as pass results, and everything it changes goes out as write
slots. The cuckoo search and the writes of its moves live in
``swl_flow_cmd_search``, and the engine's internal records are in
``swl_flow_cmd_pkg``.

The engine's slots leave through one skid buffer into admission, which may
hold them back but never reorders them. The pipeline latency from that
handshake to the pass result is fixed, but the engine does not rely on its
value. Results are matched by their pass tag, and a search matches its
results by order.

Command queue and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~

Accepted commands go into a circular queue of eight entries. An entry holds
the command, the state of its pass (none, issued, held), the write count at
which the pass was issued, and the pass result that the commit needs: match
and valid bit per way, the four candidate indices, and tenant and key of the
four occupants for the first level of a search. The action of an occupant is
not kept here because the search reads it again in the occupant's own pass.

In every cycle the oldest entry that needs a pass and has none is offered
one. A command needs a pass when its opcode is valid and its tenant is
enabled. This is evaluated again in every cycle, so a tenant that is enabled
after its command was queued still gets its pass. A queue entry is never
freed while its pass is in the pipeline, because the result would otherwise
land on the next command in that entry.

The pass tag carries who waits for the result:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 11:10
     - kind
     - 0 command, 1 search, 2 removal
   * - 9
     - epoch
     - search epoch, for search passes
   * - 2:0
     - entry
     - queue entry, for command passes

Slots are chosen in this order: a write from the outbox, a search pass, the
removal's pass, then the oldest command pass.

Write log
~~~~~~~~~

Every write takes the next write sequence number (16 bits, the first write
after reset is 1) when it enters the skid, and its way and index are shifted
into a log of the last 16 writes. The number is taken there, and not when the
commit decides, because only the skid fixes the order of a write against the
passes around it. The age unit counts the same writes as their age
operations are applied, so a removal's ``write_seq`` can be compared with our
count directly.

A pass is stale when a write handed over after it hit one of its candidates.
When a command's result arrives, we compare the log entries newer than the
pass (entry ``e`` is newer when ``e`` is below the number of writes since the
pass) with the four candidates, and a pass more than 16 writes old counts as
stale. Later writes are compared with the held candidates of every entry as
they are handed over. A stale pass goes back to the "none" state and is made
again. For example, when an INSERT of key K is queued behind a DELETE of K,
both passes are made at once and both see K. The DELETE's write then hits
the INSERT's candidate, so the INSERT's pass is made again and the INSERT
commits with OK instead of EXISTS.

Commit
~~~~~~

One commit happens at a time, and the next one starts only when every write
of the previous commit has entered the skid (the outbox is empty and the
search is idle). Without that rule a pass issued between a commit's decision
and its write would be counted as later than the write and would not be
replayed.

The head command commits when its pass is held, or when it needs none (bad
opcode or disabled tenant) and no pass of it is in the pipeline. The status
follows the order of the interface specification. A commit puts its response
with the next commit sequence number into a two-entry FIFO in front of
``m_rsp``, and it waits while that FIFO is full. Its write goes into the
outbox, an eight-entry FIFO of write slots.

A response must not leave before its writes are in the pipeline, because a
lookup accepted after the response has to see the command. Each FIFO entry
therefore carries the number of the commit's last write, and the response is
offered on ``m_rsp`` only once admission has taken that write. We count the
write slots taken by admission for this. With lookups backlogged, commands
get ``CMD_WEIGHT`` of every ``LOOKUP_WEIGHT + CMD_WEIGHT`` slots, so a
response can wait several times that long for the writes of a move.

.. list-table::
   :header-rows: 1

   * - command
     - write
     - age operation
   * - INSERT, free candidate
     - new key into the lowest free way
     - AgeFresh
   * - UPDATE
     - key with the new action into the lowest matching way
     - AgeCopy from the same slot, so the age entry is kept
   * - DELETE, removal
     - invalid entry
     - AgeClear

The head command can commit when its pass is held (or it needs none), the
engine is free and the response FIFO has room. The removal can commit when
its pass is back, it is not dropped, the engine is free, ``event_space_i`` is
high and no event waits. When both can, they take turns: after a command a
removal goes next, and after a removal a command. The turn bit only breaks
that tie. A side that cannot commit never holds the turn, so a command that
waits for room in the response FIFO does not stop removals, and a removal
that waits for event space does not stop commands. For example, with
``m_event_tready_i`` held low the removal waits while every tenant's commands
commit and answer past it, and it commits as soon as the event FIFO has room.
Both conditions come from flops and registered FIFO counts, so the decision
takes one cycle.

The unit testbench checks both cases. In ``event_stall`` a removal waits for
event space that never comes while 16 commands of another tenant arrive, and
all of them must be answered. In ``rsp_stall`` ten commands wait behind a
held response stream while the sweeper sends removals, and at least 20 of
those must commit meanwhile.

Cuckoo search
~~~~~~~~~~~~~

An INSERT whose four candidates are taken starts the search and holds the
engine until the search ends. Nothing else commits meanwhile, so the passes
of the search see a table that does not change.

The search passes the four level-1 occupants first, from the head's queue
entry. When a node's result comes back, we look at its candidates in the
other three ways, skip those that are its own slot or an ancestor's, and
either find a free one or collect the taken ones as children. The children
of one node are written as one group into the search RAM (``swl_ram_1r1w``,
256 words of up to three nodes each), so one result needs one write even when
results come back every cycle. Groups are read back in the order they were
written and their nodes passed one a cycle. This gives exactly the node order
of the specification: level by level, then by parent, then by way. The next
group is read while the current one is passed and waits in a second register,
so the passes of a level follow each other without a gap. Each group
word also carries the slots and parent numbers of the children's ancestors,
so the skip test never needs a RAM read.

Every pass in flight has its node record (level, own slot, ancestors) in a
16-entry FIFO, popped by each search result. Node results therefore need no
node number in the tag. A node with children also writes its occupant (tenant,
key and action, taken from its own slot in its own pass result) into the
parent RAM (256 words) at the next parent number. Only nodes of levels 1 to 4
have children, and there are at most 4 + 12 + 36 + 108 = 160 of them, so a
search fills both RAMs from address 0 and never wraps. The 324 nodes of level
5 sit in the 108 words written by level-4 nodes. We use 256 words rather than
160 because 160 words take two rows of 128-word macros anyway.

The search ends at the first node with a free candidate, or with FULL when
the count of nodes found but not yet handled reaches zero. The count reaches
zero exactly when the last node returns without children, because a node
with children adds at least one, so the state does not wait for the child
count. The count's own update picks one of its four neighbours (one less to
two more), each formed from its flops, rather than adding the child count. Passes of later
nodes may still be in the pipeline when the search ends. The search epoch in
the tag is flipped at every start, and results of an older epoch only pop
their node record. One bit is enough because a new search cannot end before
the results of the previous one are back.

Moves
~~~~~

The moves are written from the free end, one write a cycle into the outbox.
With a chain ``c1 ... cL`` and free slot ``f``, the occupant of ``cL`` goes
into ``f`` with AgeCopy from ``cL``, the occupant of ``c(L-1)`` into ``cL``
with AgeCopy from ``c(L-1)``, and so on, and the new key goes into ``c1``
with AgeFresh. The occupant of ``cL`` comes from its own pass result, and the
occupants of the ancestors are read from the parent RAM one cycle ahead of
their write. The outcome is registered a cycle after the last search result,
to keep the result compare out of the commit path, and the response then
enters the response FIFO with the level of the found node as the number of
moves and ``c1`` as the new key's slot.

For example, with ``L = 2`` the writes are: the level-2 node's occupant into
the free slot, the level-1 node's occupant into the level-2 node's slot, and
the new key into the level-1 slot. A lookup of either moved key finds it in
at least one slot at every cycle.

Removals
~~~~~~~~

The engine holds one removal at a time. When it is taken, the log is checked
for a write to its slot numbered above its ``write_seq``, or for a
``write_seq`` more than 16 writes old, and later writes to the slot are
compared as they are handed over. Any such write drops the removal. Checking
only the writes after the removal's own pass is not enough. A DELETE and an
INSERT into the same slot can both be on their way to the age RAM when the
sweeper reads it, and the pass would then fetch the new entry.

A removal that is not dropped makes a pass by location to fetch key and
action. It is dropped when that slot is empty or holds another tenant, and
otherwise it commits as described in Commit. It then puts the invalid entry
with AgeClear into the outbox and takes a commit sequence number. The event
waits in a register until admission has taken that write, like a response,
and then ``event_valid_o`` is raised. Space seen at the commit is still
there, since only the engine fills the event FIFO, and the next removal does
not commit while an event waits. A dropped removal takes no number and does
not wait for event space. A removal that waits for event space is held rather
than dropped, and the sweeper waits behind it. The commands that commit past
it are compared with its slot like any other write, so one that writes the
slot drops it.

Counters and statistics
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``entries_o[t]``
     - entries of tenant ``t``: +1 for INSERT OK, -1 for DELETE OK and for a removal
   * - ``table_empty_o``
     - every entry count is zero
   * - ``idle_o``
     - no command queued, no removal or event held, outbox empty and search idle
   * - ``insert_o``, ``insert_fail_o``, ``delete_o``, ``aged_o``
     - one pulse at the commit, with ``stat_tenant_o``
   * - ``depth_valid_o``, ``depth_o``
     - moves of an INSERT OK, or 6 for FULL
   * - ``pass_o``, ``move_o``
     - a pass slot or a move write taken by admission, replays included

Throughput
~~~~~~~~~~

With no lookups, an INSERT that finds a free candidate costs one pass and one
write slot. It can commit as soon as the write of the one before has entered
the skid, because its own pass was made while it waited in the queue. The unit
testbench fills the table from empty to 80% with new random keys at 2.7
cycles per INSERT (large) and 2.8 (small), against a target of 16. A FULL
answer is expensive: it takes up to 485 passes, which leave one a cycle when
admission takes them.

Age unit
--------

The age unit (``swl_flow_age``) keeps one age entry per slot of each way, marks
entries that lookups hit, and sweeps the entries in the background to find the
ones that have gone idle for their tenant's age limit. It hands those to the
command engine as removal requests and carries the engine's events out on the
event stream. The sweeper lives in ``swl_flow_age_sweep`` and the mark buffer
in ``swl_flow_age_marks``.

Age RAMs
~~~~~~~~

Each way has its own age RAM, a ``swl_ram_1r1w`` of ``D`` entries of 11 bits
(``age_entry_t``: valid, tenant, hit, age and parity). After reset we write
zero to every address of all four RAMs in parallel, which takes ``D`` cycles,
and then raise ``init_done_o``. Requests are not expected before that.

The read port of a way serves the source reads of copies and the sweeper's
reads, copies first. The write port serves, in this order:

#. the write age operation of the request in the write stage (``AgeFresh``,
   ``AgeCopy``, ``AgeClear``),
#. the sweeper's visit write,
#. the hit mark of the request in the write stage,
#. one entry of the mark buffer.

Requests from the table pass three registered stages (S1, S2 and the write
stage). The write port's choice is registered once more before it reaches the
RAM, so that the address and data nets of a way's macros start at flops, and
a request at ``age_i`` is written five edges later. A copy reads its source in
S1. The RAM returns unknown data for an address written on the same edge, a
read misses the write still held in that register, and the requests ahead of
the copy may still write the source after its read. We therefore keep the
writes of the last two edges of every way in flops and let S2 and the write
stage pick them up, the newer last. The source entry a copy writes is the
entry after every request ahead of it in the stream. The sweeper's read takes
the same two writes.

The values written are:

================  ==========================================================
Writer            Entry written
================  ==========================================================
``AgeFresh``      valid, tenant, hit 0, age 0, parity as below
``AgeCopy``       the source entry, parity as below, or a hit mark (below)
``AgeClear``      all zero
hit mark          valid, tenant, hit 1, age 0, parity 0 (no read)
sweeper visit     the visited entry, aged or with its hit cleared
================  ==========================================================

Mark buffer
~~~~~~~~~~~

A hit mark only loses its port to a sweeper write, because the table sends at
most one request a cycle and a write slot carries no lookup. The losing mark
goes into a buffer of 16 entries with one entry per slot. A later mark of the
same slot merges into it, and a mark that is written directly removes it. Any
write age operation drops the buffered mark of its slot, since that mark
belongs to the old state. In every cycle each way whose write port is still
free writes one buffered mark of that way.

A key looked up every cycle costs nothing. Its mark loses the port in the
cycle of the sweeper's write and lands in the buffer, and the mark of the next
cycle is written directly and retires the buffered one. The buffer holds one
entry and never asks for a drain slot.

When lookups hit a different slot of the sweeper's way in every cycle, the
buffer grows by at most one entry per visit and can only drain in a cycle
without a request. ``drain_req_o`` then asks admission to leave one lookup
slot empty. We count the drain slots already requested and not yet arrived,
and ask again only while the buffer holds more than ``DrainThreshold`` entries
beyond those, so every extra entry costs exactly one empty slot, and the cost
is at most one slot per visit.

The threshold leaves room for the entries that can arrive while a requested
slot travels to the write stage. ``MarkPipeDepth`` is the number of cycles
from a cycle in which admission sees ``drain_req_o`` to that slot's request at
``age_i``. We assume 8. Admission registers its slot (1 cycle), hashing takes
2 cycles and the table 4, which gives 7, so one cycle is spare. With the three
stages of this unit a requested slot reaches the write stage 11 cycles later.
Visits are at least 4 cycles apart, so at most 3 entries arrive meanwhile, and
with 3 more for the request latency the threshold is 16 - 6 = 10. A deeper pipeline needs
a larger ``MarkPipeDepth``, and the parameter check fails at elaboration when
the buffer is too small for it. As a last guard the sweeper holds its write
while the buffer is full, so a mark is never lost.

A buffered mark leaves the buffer in one of four ways: it is written to its
age entry, the sweeper's visit of its slot takes it, a copy from its slot
takes it, or a write age operation to its slot drops it. The drain takes the
lowest entry of a way in each cycle in which that way's write port is free,
that is, with no write age operation, no sweeper write and no direct mark in
the way. When the last entry of the same way was added, at most 15 other
entries of that way sat below our mark, so the mark leaves at the latest in
the 16th such free cycle after that. A mark added after ours that lands
below it starts the count again, which can only happen once per visit.

There is no bound in cycles alone. A key of the same way looked up in every
cycle keeps the port busy with direct marks, and a mark that waits below the
threshold asks for no drain slot. Such a mark is still seen by the sweeper's
visit and by a copy, and the visit of its slot takes it, so it waits at most
one sweep while sweeping is enabled.

Copies
~~~~~~

``AgeCopy`` moves an entry's age with its key. If a mark of the source waits in
the buffer, the destination gets the mark instead of the source entry and the
buffered mark is dropped. After the copy we redirect marks of the source to
the destination until the next write age operation to the source. In a chain
of moves that next write is the following step of the chain, so one
redirection register is enough. For example, with the chain ``f <- c2 <- c1``
the copy into ``f`` redirects marks of ``c2`` to ``f``, and the copy into
``c2`` ends that and redirects marks of ``c1`` to ``c2``. An ``UPDATE`` copies
a slot onto itself and sets no redirection.

Sweep parity
~~~~~~~~~~~~

The parity bit records the sweep that last counted an entry. A slot counts as
visited in the current sweep once the sweeper has passed the read of its visit.
``AgeFresh`` writes the current parity ``P`` into a visited slot and ``!P``
into one still ahead, so the first visit after the write counts the new entry,
in this sweep or the next.

``AgeCopy`` also looks at the destination. It writes ``P`` when the
destination has been visited, and otherwise the source's parity. A plain copy
would go wrong when an entry not yet counted in sweep ``k`` moves behind the
sweeper. It misses sweep ``k``, and in sweep ``k + 1`` its old parity equals
the flipped ``P``, so it would miss that sweep too and be removed two sweeps
late. With the rule above a move costs at most one sweep. No copy ever
increments the age, so a move can only delay a removal.

Sweeper
~~~~~~~

While ``sweep_enable_i`` is high the sweeper starts a visit every
``max(SWEEP_INTERVAL, 4)`` cycles, in the order way 0 slot 0 to ``D - 1``,
then ways 1, 2 and 3. After the last slot of way 3, ``P`` flips and the sweep
starts again. A visit takes at least four cycles:

==========  ===============================================================
Cycle       Step
==========  ===============================================================
read        read the entry, unless a copy uses the read port (then wait)
data        take the read data with the writes of the read edge
decide      take the writes of the next edge, compute the new entry
commit      write the new entry and push the removal request
==========  ===============================================================

The visit sees every request that was in the write stage up to and including
the data cycle. That point is the visit's read point. At the decide step a
valid entry with the hit mark set becomes ``{hit 0, age 0, parity P}``. A valid
entry with a parity other than ``P`` has its age incremented (saturating at
15) and takes ``P``. Otherwise it stays unchanged. The visit requests removal
when the new entry is valid, not hit, and its tenant has an age limit ``L``
other than 0 with ``age >= L``.

A mark of the slot that still waits in the buffer arrived before the read
point even though the RAM does not show it yet. The visit takes the entry as
marked, so it clears the hit, and drops the buffered mark when it commits.

A request of the write stage after the read point that names the visited slot,
whether a write age operation or a hit mark, cancels the visit. Nothing is
written and no removal is requested, because the slot holds newer state. A
write age operation to another slot of the same way only delays the commit.
The sweeper skips the write when the entry does not change.

A visit starts only when the removal FIFO (two entries) has room, so the
sweeper waits while the command engine holds back removals, for example while
the event stream is full.

Removals and events
~~~~~~~~~~~~~~~~~~~

A removal request carries way, index, the tenant of the age entry and
``write_seq``, the number of write age operations that had reached the write
stage at the visit's read point (16 bits, wrapping). The command engine numbers
its write slots from 1 after reset in the same order, so a write numbered above
``write_seq`` to the same slot means the sweeper saw an older entry, and the
engine drops the removal.

Events from the command engine enter a FIFO of four entries. ``event_space_o``
is high while the FIFO has room, and the engine only pushes in such a cycle.
The FIFO head drives ``m_event_tdata_o``, so TVALID and TDATA hold until
TREADY.

Aging bounds
~~~~~~~~~~~~

A full sweep takes ``4 x D x max(SWEEP_INTERVAL, 4)`` cycles plus any cycles
the sweeper waits. An entry hit at least once in every ``L - 1`` sweeps is
never removed. An entry not hit for ``L + 1`` sweeps is always removed, one
sweep later for each move. A write to a slot between the read and the commit
of its visit, or between a removal request and its commit, also costs that
entry one sweep, and an ``UPDATE`` can do this as well as a move.

Unit testbench
~~~~~~~~~~~~~~

The testbench ``tb_swl_flow_age`` acts as the table, admission and command
engine around the unit. It leaves the request slot empty ``MarkPipeDepth``
cycles after each cycle of ``drain_req_o`` and counts sweeps at the parity
flip. It keeps a model of every age entry, updated with the rules above as
each request reaches the write stage, and checks every visit against it: the
entry seen at the read point, whether the visit may commit or must cancel, the
entry written and the removal decision. It also keeps the last hit or write of
each slot. At every removal request it checks that the entry was not hit
within the last ``L`` sweeps (``L - 1`` after a write), and at every sweep end
that each entry idle for ``L + 1`` sweeps plus its moves has been requested.

===================  =========================================================
Run                  Stimulus
===================  =========================================================
random               inserts, deletes, moves, updates and marks at 50% fill
slow_sweep           as random, ``SWEEP_INTERVAL`` 7
short_interval       as random, ``SWEEP_INTERVAL`` 1 (acts as 4)
hot_key              one key in way 0 marked every cycle while the rest ages
spread_marks         marks on the sweeper's way every cycle, some just ahead
spread_distinct      marks on random slots of the sweeper's way every cycle
moves                85% fill, moves with marks before and during the copy
event_stall          event TREADY 1%, removal ready 30%
reset                reset under traffic, initialization and a fresh run
pause_and_interval   as random, the sweeper paused and its interval changed
copy_marked          a mark held in the buffer, then a copy of its slot
===================  =========================================================

Every run also checks the event stream order and data, ``event_space_o``, the
``write_seq`` of each request, no more drain requests than visits, a buffer
that never fills, and for hot_key and the spread runs at most one empty slot
per ``max(SWEEP_INTERVAL, 4)`` cycles. In hot_key at most two drain slots
are allowed, and none is requested. copy_marked fails below 100 copies
that meet a buffered mark, and makes 32,263 in the large build and 7,492 in
the small on seed 7. All 22 runs (eleven per build) pass with
``make flow-unit-test``.

Timing and layout
-----------------

Every build is synthesized at the ASAP7 slow corner with a clock of
3,125 ps (``make flow-synth``). The reduced build is also laid out
(``make flow-pnr``), and the small build has been laid out twice. As for
the LPM engine, synthesis gives two figures. The first is its own timing
with its estimate of the layout. The second is the worst slack of its path
report, labelled unbuffered, because that report takes ideal clocks and
wires by fan-out before any buffering.

The reduced build
~~~~~~~~~~~~~~~~~

The reduced build (``FlowReduced``) is the one that is laid out. It keeps
every unit at two tenants, 256 slots per way and a result buffer of 32
entries. A way then takes one row of six RAM macros. The search RAMs do not
shrink with the build, and they keep the register file macros in the layout.
The age RAMs (256 x 11 bits per way) and the result RAM (32 x 66 bits) stay
under 4,096 bits, so they are flops.

.. list-table::
   :header-rows: 1

   * - arrays
     - macro
     - count
   * - way RAMs
     - ``fakeram_256x64``
     - 24
   * - search group RAM (36) and parent RAM (12)
     - ``fakeregfile_128x64``
     - 48

It synthesizes to 265,126 cells with 65,025 registers, a little more than
the small build, because its age and result RAMs are flops. Most of the
block does not shrink with the build: keys are 320 bits wide everywhere, and
the search RAMs and their registers are the same in every build.

Timing changes
~~~~~~~~~~~~~~

Three paths of the large build were changed to meet the clock in both
figures. The search's node count and state took the child count of a pass
result through an adder, the credit flags of completion took the credit
port through the counter's mux and adder, and the age unit's write port
selection drove the address and data nets of all 32 macro rows of a way.
The search and the credit flags now avoid the adders (see Cuckoo search and
Output and credits), and the age RAMs write from flops (see Age RAMs). No
latency was added at any port.

A later run put the sweeper's removal decision short of the clock in the
unbuffered report of the large build (see Results). The bypass match of the
visited slot starts at the age write flops, whose index bits also drive the
macros and every other bypass compare, and it sat in series with the
tenant's age limit and the age compare. The decide step now forms the
removal twice, once for the entry read and once for the entry written on the
edge before, and the match only selects between them. The logic is
unchanged, and the old and new sweeper were proved equivalent (see the flow
table test plan). The latest path of the large build by the estimate now
ends at the command engine's slot register, from the head pointer of its
command queue, and the unbuffered report ends at completion's credit
counters, from the credit port. In the small build the estimate ends at the
response stream's TVALID and the unbuffered report at the search's parent
count. Note that the margins move between runs. With this change the large
build's estimate lost 74 ps on the command engine path, which the change
does not touch.

Layout
~~~~~~

Layout uses the LPM engine's settings and constraints with the flow table's
top, build and netlist. Two layout settings are the flow table's own: the
hold margin of the repair (25 ps), and a second hold repair after global
route with a higher buffer limit. ``make flow-pnr`` lays out the reduced
build, and ``make flow-pnr PNR_BUILD=small`` the small one.

In the reduced build setup closes with room to spare at both corners, but
hold at the BC corner is hard to close. The clock uncertainty of 50 ps
applies to hold as well, and at the BC corner a flop's clock-to-output
delay is only about 45 ps, so nearly every register needs hold buffers.
After clock tree synthesis the repair finds about 65,300 endpoints short
with a margin of 25 ps and 65,600 with 30 ps. Both of the flow's own
passes, after clock tree synthesis and on global route wires, stop at their
buffer limit of 20 % of the instances (about 60,600 and 72,700 buffers)
with endpoints still short. The macros' write data lose another 21 to
27 ps once routed, because the global route estimate puts more delay on
these long nets than the routed wires have.

We made six runs at the BC corner:

.. list-table::
   :header-rows: 1

   * - hold repair
     - worst routed hold slack, BC
     - what was short
   * - margin 12 ps (an earlier run, before the sweeper change)
     - -10.3 ps
     - the macros' write data and addresses
   * - margin 30 ps
     - -15.6 ps
     - the macros' write data and many registers, both passes at their
       buffer limit
   * - margin 25 ps
     - -9.8 ps
     - 7,754 endpoints (-17.7 ns in total), almost all register to
       register, such as the register file's H3 matrix and the command
       engine's occupant flops, and 15 macro pins, both passes at their
       buffer limit
   * - margin 25 ps, and a second repair after global route with a limit
       of 50 %
     - -1.9 ps
     - one write data pin of a way RAM macro
   * - margin 30 ps, and the second repair
     - -0.03 ps
     - write data of the first RAM macro of way 0
   * - margin 35 ps, and the second repair
     - -0.2 ps
     - write data of the same macro

The second repair is the one in use. It runs after the flow's own repair
on global route wires, with the same margin. In the reduced build it found
20,438 endpoints short, added 40,125 buffers and brought every endpoint up
to the margin by the global route estimate, while the utilization rose from
60.9 % to 63.2 %. The new buffers are then legalized and their nets routed,
as the flow does after its own repair. Once routed, every register meets
hold at the BC corner, and only six endpoints are under 5 ps, all of them
write data pins of way RAM macros. The worst is bit 12 of the first macro
of way 0 at -1.9 ps. Its write data flop drives a hold buffer and an
inverter with four macro pins on its net, and the path lost about 27 ps
between the global route estimate and the routed wires, more than the
margin. Hold at the BC corner is therefore still missed in the reduced
build, by 1.9 ps at one pin. With a margin of 30 ps the same run left one
path 0.03 ps short, from ``ram_wdata_q`` of the table to the write data of
the first RAM macro of way 0, and with 35 ps 0.2 ps short on the same
macro. Setup at the WC corner fell to +72.6 ps and +110.4 ps in those runs.
The margin stays at 30 ps, the closest of the six, and hold at the BC
corner stays an open item of the reduced build.

The small build was laid out twice. It has 178 macros: 96 way RAM macros,
and 82 register file macros for the age RAMs (32), the search (48) and the
result RAM (2). Its core is nearly twice the reduced build's, and the
router takes it whole without a DRC violation. With the flow's own repairs
alone, setup closed at both corners, with 25.3 ps to spare at the WC
corner, and hold at the BC corner failed in the same way as in the reduced
build. Both passes stopped at their buffer limit, and 4,968 endpoints
stayed short (-7.4 ns in total). The worst was -19.6 ps on a way RAM
macro's write data, and 83 of them were macro pins. The rest were
registers, most of them the register file's H3 matrix.

With the second repair, which found 24,314 endpoints short and added 39,622
buffers, hold at the BC corner misses by 1.8 ps at three endpoints (a
pass register of the table and two register file macro pins). Setup at the
WC corner now misses as well, by 51.2 ps at 22 endpoints, all of them
completion's credit counters fed from the credit port. Inputs have a
minimum delay of only 50 ps, far below the clock tree's delay to these
flops (about 460 ps at the WC corner), so hold from the port needs a long
chain of hold buffers (48 on the worst path). At the WC corner the same
buffers push the credit adder's path past the clock. The synthesized
netlist has the same figures as in the earlier run, so the loss most likely
comes from the buffers of the second repair.

In both builds hold at the BC corner is now short by about 2 ps at a few
endpoints, most of them macro write data pins. The small build in addition
loses setup on its credit paths. A larger hold margin with the higher buffer
limit, a setup margin for the second repair and a hold uncertainty below
50 ps in the constraints were not tried. The last would depart from the
LPM engine's constraints, which the flow table uses as they are.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - measured by
   * - large build, synthesis estimate and unbuffered worst slack
     - met with 40 ps to spare (389,923 cells, 90,773 registers),
       unbuffered +85.1 ps
     - ``make flow-synth`` on 7ec997c
   * - small build, synthesis estimate and unbuffered worst slack
     - met with 75 ps to spare (250,338 cells, 59,130 registers),
       unbuffered +412.4 ps
     - ``make flow-synth`` on 7ec997c
   * - reduced build, synthesis estimate and unbuffered worst slack
     - met with 98 ps to spare (265,126 cells, 65,025 registers),
       unbuffered +237.4 ps
     - ``make flow-synth`` on 7ec997c
   * - reduced build, routed worst setup and hold slack, WC
     - +72.6 ps setup, +61.5 ps hold
     - ``make flow-pnr`` on 5689b9f
   * - reduced build, routed worst setup and hold slack, BC
     - +816.7 ps setup, -0.03 ps hold at one macro pin, missed (see
       Layout)
     - ``make flow-pnr`` on 5689b9f
   * - reduced build, routing
     - every net routed (493,595), no DRC violation
     - ``make flow-pnr`` on 5689b9f
   * - reduced build, area
     - 88,784 um2 of cells (30,337 um2 of macros, 497,476 cells) in a core
       of 139,496 um2, 63.6 %
     - ``make flow-pnr`` on 5689b9f
   * - reduced build, layout with a hold margin of 25 ps and the second
       repair
     - WC +485.0 ps setup, +69.8 ps hold, BC +942.1 ps setup, -1.9 ps
       hold, every net routed (472,516), no DRC violation, 63.0 %
     - ``make flow-pnr`` on f35ae10
   * - reduced build, layout with a hold margin of 25 ps and the flow's
       own repairs alone
     - WC +498.2 ps setup, +23.5 ps hold, BC +940.3 ps setup, -9.8 ps
       hold, every net routed (432,391), no DRC violation, 60.6 %
     - ``make flow-pnr`` on 0b9248c
   * - reduced build, layout with a hold margin of 30 ps and the flow's
       own repairs alone
     - WC +136.1 ps setup, +28.1 ps hold, BC +830.3 ps setup, -15.6 ps
       hold, every net routed (432,383), no DRC violation, 59.9 %
     - ``make flow-pnr`` on 7ec997c
   * - small build, routed worst setup and hold slack, WC
     - -51.2 ps setup at 22 endpoints, missed (see Layout), +52.4 ps hold
     - ``make flow-pnr PNR_BUILD=small`` on f35ae10
   * - small build, routed worst setup and hold slack, BC
     - +798.6 ps setup, -1.8 ps hold at three endpoints, missed (see
       Layout)
     - ``make flow-pnr PNR_BUILD=small`` on f35ae10
   * - small build, routing and area
     - every net routed (487,708), no DRC violation, 147,190 um2 of cells
       (90,448 um2 of macros, 492,187 cells) in a core of 255,852 um2,
       57.5 %
     - ``make flow-pnr PNR_BUILD=small`` on f35ae10
   * - small build, layout with the flow's own repairs alone
     - WC +25.3 ps setup, +12.5 ps hold, BC +801.3 ps setup, -19.6 ps
       hold, every net routed (448,086), no DRC violation, 56.3 %
     - ``make flow-pnr PNR_BUILD=small`` on 0b9248c
   * - reduced build, synthesized netlist against the RTL
     - equivalent, whole design, macros at their pins, 388 s
     - ``make flow-equivalence-synth`` on 7ec997c
   * - reduced build, routed netlist against the RTL
     - equivalent, whole design, macros at their pins, 156 s
     - ``make flow-equivalence-routed`` after ``make flow-pnr`` on 5689b9f
   * - reduced build, routed netlist of the third attempt against the RTL
     - equivalent, whole design, macros at their pins, 115 s
     - ``make flow-equivalence-routed`` on 2a51064, after ``make flow-pnr``
       on f35ae10
   * - reduced build, routed netlist of the flow's own repairs against the
       RTL
     - equivalent, whole design, macros at their pins, 376 s
     - ``make flow-equivalence-routed`` on 0b9248c
   * - reduced build, synthesized netlist, ``random_traffic`` on its own seed
     - pass, 144,906 checks
     - ``make flow-gls`` on 0b9248c
   * - reduced build, synthesized netlist from unknown state
     - the eight control outputs known for 32 cycles after reset
     - ``make flow-gls`` on 0b9248c

The layout runs on f35ae10 synthesized the reduced and small builds again
from the RTL of that commit, with the same cells, registers and margins as
above.

Before the sweeper change, ``make flow-synth`` on b9caa9b gave the large
build 114 ps to spare by the estimate and -18.3 ps unbuffered, the small
build 144 ps and +382.1 ps, and the reduced build 182 ps and +196.6 ps.
