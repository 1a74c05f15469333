Swellendam flow table interface specification
=============================================

The flow table looks up an exact 320-bit key in one tenant's table and
returns the 48-bit action stored with it. The table is a four-way cuckoo hash
in on-chip RAM. Every key has one candidate slot in each way, chosen by four
tenant-salted H3 hashes, and a lookup reads all four candidates at once.
Commands insert, update and delete entries. When all four candidates of a new
key are taken, the block searches for a chain of up to five moves, each of an
entry to another of its own candidates, and makes the moves in hardware. An
aging sweeper removes entries that have not been hit for a tenant's age limit
and reports each removal on an event stream. This document specifies what is
seen at the ports and registers. The microarchitecture is described in the
flow table microarchitecture document.

Builds
------

The top module ``swl_flow`` has one parameter, ``Build``, of type
``swl_flow_pkg::flow_build_e``.

.. list-table::
   :header-rows: 1

   * - figure
     - ``FlowLarge``
     - ``FlowSmall``
     - ``FlowReduced``
   * - tenants ``T``
     - 16
     - 4
     - 2
   * - ways
     - 4
     - 4
     - 4
   * - slots per way ``D``
     - 4,096
     - 1,024
     - 256
   * - slots in all
     - 16,384
     - 4,096
     - 1,024
   * - index width ``IdxW`` (log2 ``D``)
     - 12
     - 10
     - 8
   * - result buffer entries ``B``
     - 256
     - 64
     - 32

The reduced build is the one that is laid out. Index fields are 12 bits wide
in every build, and the smaller builds leave their upper bits zero.

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (320 MHz). ``rst_ni`` is an
active-low asynchronous reset whose release is synchronized inside the block
over two clock edges. After the internal reset ends, the block clears the
valid bit of every slot and every age entry, which takes ``D`` cycles. Until
then no port accepts a transfer: the lookup and command TREADY and the
credit ready are low, APB PREADY is low from the first rising edge in reset
(see below), and every valid output is low. STATUS.READY rises when the
clearing is done.

A reset in mid-traffic discards everything the block holds: queued lookups,
results not yet sent, credits, queued commands and their responses, events,
statistics, configuration and the table contents. The partners of the
lookup, result, credit, command, response and event streams must be reset
with the block.

The APB requester and the receiver of ``irq_o`` need not be reset with the
block, so PREADY, PSLVERR, PRDATA and ``irq_o`` change only at rising edges
of ``clk_i``, in reset as at any other time. When ``rst_ni`` falls between
two edges they keep their values until the next edge, and a transfer whose
PREADY is already high completes there with the data it showed. From the
first rising edge at which ``rst_ni`` is low until the internal reset ends,
PREADY, PSLVERR and ``irq_o`` are low and PRDATA is zero. An APB access
whose PSEL is high while the block is not ready waits, and is answered once
the block is ready.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, active-low asynchronous reset
   * - ``s_lookup_tvalid_i``, ``s_lookup_tready_o``, ``s_lookup_tdata_i``
     - in, out, in
     - 1, 1, 344
     - lookup request stream
   * - ``ingress_space_o``
     - out
     - ``T``
     - bit ``t`` is set while tenant ``t``'s ingress queue can take two more lookups
   * - ``m_result_tvalid_o``, ``m_result_tready_i``, ``m_result_tdata_o``
     - out, in, out
     - 1, 1, 72
     - lookup result stream
   * - ``credit_valid_i``, ``credit_ready_o``, ``credit_tenant_i``, ``credit_count_i``
     - in, out, in, in
     - 1, 1, 4, 8
     - result credits
   * - ``s_cmd_tvalid_i``, ``s_cmd_tready_o``, ``s_cmd_tdata_i``
     - in, out, in
     - 1, 1, 392
     - command stream
   * - ``m_rsp_tvalid_o``, ``m_rsp_tready_i``, ``m_rsp_tdata_o``
     - out, in, out
     - 1, 1, 72
     - command response stream
   * - ``m_event_tvalid_o``, ``m_event_tready_i``, ``m_event_tdata_o``
     - out, in, out
     - 1, 1, 424
     - aged-out entries
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``, ``pprot_i``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 requester side
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 completer side
   * - ``irq_o``
     - out
     - 1
     - high while ``ERR_STATUS & IRQ_MASK`` is non-zero

Every stream follows AXI4-Stream rules: TVALID and TDATA stay steady until
TREADY.

Lookups
-------

Request
~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 319:0
     - ``key``
     - the flow key, every bit compared
   * - 335:320
     - ``tag``
     - returned with the result
   * - 339:336
     - ``tenant``
     - tenant number, below ``T``
   * - 343:340
     - reserved
     -

Each tenant has an ingress queue of four lookups. ``s_lookup_tready_o`` is
low only while the block is not ready and while the queue of the tenant named
by the offered request is full. A request whose tenant is ``T`` or above
(possible in the small and reduced builds) is accepted and dropped without a
result, and it sets ``ERR_STATUS.BAD_TENANT``.

Result
~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``tag``
     - the request's tag
   * - 19:16
     - ``tenant``
     - the request's tenant
   * - 21:20
     - ``status``
     - 0 HIT, 1 MISS, 2 DISABLED
   * - 69:22
     - ``action``
     - the entry's action for HIT, otherwise zero
   * - 71:70
     - reserved
     -

A lookup hits when a valid slot among its four candidates holds its tenant
and key. A lookup of a tenant whose ``TENANT_CTRL.ENABLE`` is clear when the
lookup enters the pipeline returns DISABLED without reading the table. Every
accepted lookup of a tenant below ``T`` produces exactly one result. Results
of one tenant leave in the order in which their requests were accepted. The
order between tenants is free.

Each lookup reads the four ways at one instant between two writes of the
command engine, so it sees every earlier command either wholly or not at all,
except during a move. While an entry moves it is present in both its old and
its new slot for a few cycles, with the same action in both. A lookup that
finds its key in two ways reports the lowest way.

Result buffer quotas
~~~~~~~~~~~~~~~~~~~~

A lookup takes one entry of the result buffer of ``B`` entries when it enters
the pipeline, and gives it back when its result is handed over. Tenant ``t``
has a guarantee ``G[t]`` and a shared limit ``S[t]`` (register ``QUOTA``).
With ``in_use[t]`` the entries held by tenant ``t``, the shared pool is
``B - sum(G)`` and the entries taken from it are
``shared_in_use = sum over t of max(0, in_use[t] - G[t])``. A lookup of
tenant ``t`` may take an entry when ``in_use[t] < G[t]``, or when
``in_use[t] < G[t] + S[t]`` and ``shared_in_use < B - sum(G)``. A lookup that
may not take an entry waits in its ingress queue. Lookups that may take an
entry are picked round robin over the tenants, one a cycle.

Result credits
~~~~~~~~~~~~~~

Each tenant has a 16-bit credit counter, zero after reset. A credit transfer
(``credit_valid_i`` and ``credit_ready_o`` high) adds ``credit_count_i`` to
the counter of ``credit_tenant_i``. A result of a tenant is offered only
while its counter exceeds the number of its results already chosen for the
output and not yet sent, and its handshake takes one credit. A transfer and a
handshake of the same tenant in one cycle both count: the new value is the
old one plus the transfer minus one. A new value above 65,535 saturates at
65,535 and sets ``ERR_STATUS.CREDIT_OVERFLOW``. A transfer naming
a tenant of ``T`` or above is ignored. ``credit_ready_o`` is low only while
the block is not ready. Results are chosen round robin among the tenants
that have a result waiting and a credit for it, at most one a cycle.

A tenant without credits keeps its results in the buffer and stops admitting
lookups once its quota is used up. Other tenants are not affected.

Hash
----

Way ``w`` places a key at ``index_w = H3(M_w, x)`` reduced to its low
``IdxW`` bits, with ``x = {tenant, key}`` (``x[319:0]`` the key,
``x[323:320]`` the tenant). ``H3(M, x)`` is the XOR of the matrix rows
``M[i]`` for every bit ``i`` of ``x`` that is set, and is given by the
function ``h3`` of ``swl_flow_pkg``. Each way has its own matrix of 324 rows
of ``IdxW`` bits, written over APB. The matrices are zero after reset, so
software must write them before the first command.

Commands
--------

Command and response
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 319:0
     - ``key``
     - the flow key
   * - 367:320
     - ``action``
     - the action, for INSERT and UPDATE
   * - 383:368
     - ``tag``
     - returned with the response
   * - 387:384
     - ``tenant``
     - tenant number
   * - 389:388
     - ``opcode``
     - 0 INSERT, 1 UPDATE, 2 DELETE, 3 invalid
   * - 391:390
     - reserved
     -

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``tag``
     - the command's tag
   * - 19:16
     - ``tenant``
     - the command's tenant
   * - 22:20
     - ``status``
     - 0 OK, 1 EXISTS, 2 NOT_FOUND, 3 FULL, 4 QUOTA, 5 DISABLED, 6 BAD_OPCODE
   * - 24:23
     - ``way``
     - way of the entry, see below
   * - 36:25
     - ``index``
     - index of the entry in its way
   * - 39:37
     - ``moves``
     - moves made by an INSERT with status OK, otherwise zero
   * - 71:40
     - ``seq``
     - commit sequence number

The response echoes the command's tag and its 4-bit tenant as given, also
for a tenant of ``T`` or above. ``way`` and ``index`` give the new key's
slot for an INSERT with status OK,
and the slot of the entry found for EXISTS and for UPDATE and DELETE with
status OK. They are zero for every other status.

The block accepts a command while its queue of eight commands has room and
the block is ready, except in the cycle in which an APB write to a matrix is
accepted. A command leaves the queue when it commits, and its response then
waits for the response stream, so with the response stream held the block
takes ten commands. Responses leave in the order in which the commands were accepted.

Statuses
~~~~~~~~

A command is checked when it commits, in this order:

.. list-table::
   :header-rows: 1

   * - condition
     - status
     - effect
   * - opcode 3
     - BAD_OPCODE
     - none
   * - tenant ``T`` or above, or ``TENANT_CTRL.ENABLE`` clear
     - DISABLED
     - none
   * - INSERT of a key that is present
     - EXISTS
     - none
   * - INSERT while the tenant holds ``ENTRY_LIMIT`` entries or more
     - QUOTA
     - none, and no search is made
   * - INSERT with a free candidate
     - OK, 0 moves
     - the key is written into the free candidate of the lowest way
   * - INSERT with four taken candidates and a chain found by the search
     - OK, 1 to 5 moves
     - the chain is moved and the key written
   * - INSERT with no chain of five moves or fewer
     - FULL
     - none, and ``ERR_STATUS.FULL`` is set
   * - UPDATE of a present key
     - OK
     - the action of its slot is replaced and its age entry kept
   * - DELETE of a present key
     - OK
     - its slot and age entry are cleared
   * - UPDATE or DELETE of a key that is not present
     - NOT_FOUND
     - none

Commit order and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Commands commit one at a time, in the order accepted, and the sweeper's
removals (see Aging) commit between them. When both can commit, a command and
a removal take turns. A command that waits for room in the response stream
does not stop removals, and a removal that waits for room in the event stream
does not stop commands. Every commit takes the next commit sequence number,
starting at 0 after reset and wrapping after 2^32 - 1, and carries it in its
response or its event. The responses and events together therefore carry
every number once, and a model that applies them in sequence order sees the
table as the block changed it. A command's effect is visible to every lookup
that enters the pipeline after its last write, and to no lookup that read
the table before its first write.

Cuckoo search
~~~~~~~~~~~~~

When the four candidates of a new key are all taken, the block searches
breadth first for a chain of moves. A node is a taken slot with its
occupant. The four candidates' occupants are the nodes of level 1, in way
order. Nodes are handled in the order they were found: level by level, and
within a level in the order of their parents and then by way.

Handling node ``n`` at way ``w`` and index ``i``, with occupant key ``K`` of
tenant ``u``, the block looks at ``K``'s candidates in the other three ways
``v``, in increasing ``v``, at ``index_v(u, K)``. A candidate that is the slot
of ``n`` or of one of ``n``'s ancestors is skipped, so that no chain moves an
entry over itself. The first free candidate ends the search, and the number
of moves is the level of ``n``. Otherwise, when the level of ``n`` is below
five, each taken candidate that was not skipped becomes a node of the next
level. The search fails with FULL after the last node of level 5. It handles
at most 4 + 12 + 36 + 108 + 324 nodes. We search five moves deep because
four leave the large build short of the fill target on about one table in
four: with random matrices and keys, the reference model fills 95.2% of the
slots on average before the first FULL, and 94.2% at worst over 20 seeds,
against 96.3% at worst with five.

The moves are made from the free end of the chain. The occupant of the
deepest node is written into the free slot, then the occupant of its parent
into the slot just vacated, and so on, and finally the new key into the
level-1 candidate. Every step is one write, so every key on the chain is
present in at least one slot at every cycle. A moved entry keeps its age.

For example, if key ``A``'s candidates are all taken, and the occupant ``B``
of ``A``'s way-0 candidate has a free candidate in way 2, the block writes
``B`` into that way-2 slot and then ``A`` into ``B``'s old way-0 slot, and
answers OK with one move and way 0.

Aging
-----

Each slot has an age entry with a hit mark, a 4-bit age and the parity of
the sweep that last visited it. A lookup that hits sets the mark of the slot
it reports. When ``CTRL.SWEEP_ENABLE`` is set, the sweeper visits one slot
every ``max(SWEEP_INTERVAL, 4)`` cycles, in order of way and index (way 0
index 0 up to way 3 index ``D - 1``). It starts no visit while the command
engine cannot take a removal, that is while an earlier removal waits for the
event stream or for its turn to commit, so a full sweep takes
``4 x D x max(SWEEP_INTERVAL, 4)`` cycles plus those pauses. A visit of a valid entry clears
the mark and sets the age to zero if the mark was set, and otherwise adds one
to the age, at most once per sweep and up to 15. When the age reaches the
tenant's ``AGE_LIMIT``, the sweeper asks the command engine to remove the
entry. An ``AGE_LIMIT`` of zero turns aging off for the tenant. A disabled
tenant's entries keep aging, so software can empty a tenant by disabling it
and setting a small age limit.

A removal is made only if the slot has not been written since the sweeper
read its age entry. It commits like a command, takes a sequence number and
sends one event with the entry's tenant, key, action, way and index. The
event stream holds removals while it is full, so no entry is removed without
its event. The waiting removal is kept, not dropped, and the sweeper waits
behind it, while the commands of every tenant still commit and answer. It
commits once the stream has room, unless a write to its slot drops it first,
so it stays within the second bound below. A removal that finds its slot
written since is dropped, with no event and no sequence number, and the
sweeper finds the entry again on a later sweep if it is still idle.

These bounds hold for every entry, counted in full sweeps while sweeping is
enabled and the tenant's ``AGE_LIMIT`` is unchanged:

* an entry hit at least once in every ``AGE_LIMIT - 1`` sweeps is never
  removed;
* an entry not hit for ``AGE_LIMIT + 1`` sweeps is removed, at the latest
  one further sweep later for each time it was moved or updated in that
  period, and one more sweep later for each sweep in which the event stream
  was full.

A move copies the age entry with the entry, so a move neither resets nor
advances an entry's age. A hit mark that lands while its entry moves is kept
by the entry in its new slot.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 319:0
     - ``key``
     - the removed entry's key
   * - 367:320
     - ``action``
     - its action
   * - 371:368
     - ``tenant``
     - its tenant
   * - 373:372
     - ``way``
     - its way
   * - 385:374
     - ``index``
     - its index
   * - 417:386
     - ``seq``
     - commit sequence number of the removal
   * - 423:418
     - reserved
     -

Registers
---------

The APB4 port has a 16-bit byte address and 32-bit data. Every access takes
one wait state: PREADY is asserted in the second cycle of the access phase,
and not before the block is ready. Writes must have all four PSTRB bits set.
PPROT is ignored. PSLVERR is returned, and nothing changes, for the cases
listed under each register and for:

* any access to an address that is not listed, including addresses that are
  not a multiple of four (reads then return zero);
* a write to a read-only register;
* a write with a PSTRB other than 1111.

Reserved bits are ignored on writes and read as zero. A read of a
write-only register returns zero without PSLVERR. An accepted write takes
effect at the end of its first access cycle.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 7:0 ``T``, 15:8 log2 ``D``, 17:16 build (0 large, 1 small, 2
       reduced), 27:24 minor and 31:28 major release number, reading 1.0
   * - 0x0004
     - ``CTRL``
     - RW
     - 0 ``SWEEP_ENABLE``
   * - 0x0008
     - ``STATUS``
     - RO
     - 0 ``READY`` (clearing after reset done), 1 ``CMD_IDLE`` (no command
       accepted and not yet committed, no removal under way), 2 ``EMPTY``
       (no entry held)
   * - 0x000C
     - ``ERR_STATUS``
     - RW1C
     - sticky causes: 0 ``CREDIT_OVERFLOW``, 1 ``BAD_TENANT``, 2 ``FULL``
   * - 0x0010
     - ``IRQ_MASK``
     - RW
     - 2:0, one bit per cause
   * - 0x0014
     - ``ERR_TENANT``
     - RO
     - 3:0, tenant of the most recent error event
   * - 0x0018
     - ``SWEEP_INTERVAL``
     - RW
     - 15:0, cycles per sweeper visit, values below 4 act as 4
   * - 0x001C
     - ``WEIGHTS``
     - RW
     - 7:0 ``LOOKUP_WEIGHT``, 15:8 ``CMD_WEIGHT``, 0 acts as 1
   * - 0x0020
     - ``SHARED_IN_USE``
     - RO
     - 9:0, result buffer entries taken from the shared pool
   * - 0x0024
     - ``ENTRIES``
     - RO
     - 15:0, entries held by all tenants
   * - 0x0040 + 8k
     - global counters
     - RO
     - 48-bit counters, ``k`` = 0 ``MOVES``, 1 ``PASSES``, 2 to 7
       ``DEPTH[0..5]``, 8 ``DEPTH_FULL``
   * - 0x00C0
     - ``GLOBAL_STAT_CLEAR``
     - WO
     - 0 ``CLEAR``: writing 1 clears the global counters

Reset values are zero, except ``SWEEP_INTERVAL`` (64) and ``WEIGHTS``
(``LOOKUP_WEIGHT`` 15, ``CMD_WEIGHT`` 1). ``MOVES`` counts move writes,
``PASSES`` the table reads made for commands and removals (replays
included). A BAD_OPCODE command makes no pass, and a DISABLED command makes
one only if its tenant was enabled when its pass was made. ``DEPTH[m]``
counts the INSERTs answered OK with ``m`` moves, ``DEPTH_FULL`` those
answered FULL.

``WEIGHTS`` shares the pipeline slots between lookups and the command engine
(its commands and the sweeper's removals) by deficit round robin. Either side
takes every slot that the other leaves, and a side that takes slots while the
other is busy but has nothing to send in that cycle pays for them out of its
next turn. With both sides busy, the command engine gets
``CMD_WEIGHT / (LOOKUP_WEIGHT + CMD_WEIGHT)`` of the slots, or every slot it
can use if that is less, and lookups get the rest.

Each cause sets its bit of ``ERR_STATUS`` and records the tenant in
``ERR_TENANT``. When several causes arrive in one cycle, the tenant of the
lowest cause bit is recorded. A cause that arrives in the cycle of its
write-1-to-clear stays set.

Tenant registers
~~~~~~~~~~~~~~~~

Tenant ``t`` has these at ``0x0400 + 0x20 t``. They take effect at once.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``TENANT_CTRL``
     - RW
     - 0 ``ENABLE``
   * - 0x04
     - ``ENTRY_LIMIT``
     - RW
     - 15:0, entries the tenant may hold, reset ``4 x D``
   * - 0x08
     - ``AGE_LIMIT``
     - RW
     - 3:0, sweeps without a hit before removal, 0 turns aging off
   * - 0x0C
     - ``QUOTA``
     - RW
     - 8:0 ``GUARANTEED``, reset ``B / T``; 24:16 ``SHARED``, reset ``B``
   * - 0x10
     - ``ENTRIES``
     - RO
     - 15:0, entries held by the tenant
   * - 0x14
     - ``CREDITS``
     - RO
     - 15:0, the tenant's credit counter

A ``QUOTA`` write returns PSLVERR unless, with the new value, the sum over
every tenant ``u`` of ``max(GUARANTEED[u], in_use[u])`` is at most ``B``.

Matrices
~~~~~~~~

Row ``i`` (0 to 323) of way ``w``'s matrix is at ``0x1000 + 0x800 w + 4 i``,
read and write, in bits ``IdxW - 1:0``. A new matrix strands every entry
placed with the old one, so a matrix write returns PSLVERR unless every
tenant is disabled, ``STATUS.EMPTY`` and ``STATUS.CMD_IDLE`` are set. The
command stream accepts nothing in the cycle of an accepted matrix write.

Statistics
~~~~~~~~~~

Tenant ``t`` has eight 48-bit counters at ``0x8000 + 0x80 t``. Each counter,
like the global ones, has a LO word (bits 31:0) at its offset and a HI word
(bits 47:32 in bits 15:0) four bytes above it. Counters are zero after reset
and wrap after 2^48 - 1.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x00
     - ``LOOKUPS``
     - lookups of the tenant entering the pipeline, disabled ones included
   * - 0x08
     - ``HITS``
     - lookups answered HIT
   * - 0x10
     - ``MISSES``
     - lookups answered MISS
   * - 0x18
     - ``INSERTS``
     - INSERTs answered OK
   * - 0x20
     - ``INSERT_FAILS``
     - INSERTs answered FULL or QUOTA
   * - 0x28
     - ``DELETES``
     - DELETEs answered OK
   * - 0x30
     - ``AGED``
     - removals by aging
   * - 0x38
     - ``CREDIT_STALL``
     - cycles in which the tenant had a result not yet chosen for the output
       and no credit left for it
   * - 0x40
     - ``STAT_CLEAR``
     - WO, 0 ``CLEAR``: writing 1 clears the tenant's counters

A read of a LO word returns bits 31:0 and copies bits 47:32 of that counter
into its own holding register, which a read of the HI word returns. Software
reads LO and then HI and gets one 48-bit value, even when the counter
carries into bit 32 in between. The holding registers are zero after reset,
so a HI read with no LO read of that counter since reset returns zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a lookup and a command on one key
     - the lookup's result is the one from before or after the command. A
       lookup accepted after the command's response was handed over sees
       the command
   * - two commands on one key
     - applied in the order accepted
   * - a command and a removal on one slot
     - applied in commit sequence order; a removal whose slot was written
       since the sweeper read it is dropped
   * - an INSERT that moves entries and a lookup of a moved key
     - the lookup hits, in the old or the new slot, with the same action
   * - a hit mark and a move of its entry
     - the mark is kept by the entry in its new slot
   * - a credit transfer and a result of one tenant in one cycle
     - both count
   * - a matrix write and a command in one cycle
     - the write takes effect and the command waits a cycle
   * - ``TENANT_CTRL.ENABLE`` cleared with lookups in flight
     - lookups that entered the pipeline before the write complete
       normally, later ones return DISABLED
   * - ``ENTRY_LIMIT`` lowered below the entries held
     - no entry is removed; INSERTs return QUOTA until the tenant holds
       fewer entries than the limit
   * - a ``STAT_CLEAR`` write and an event of one of the tenant's counters
     - an event in the clear's first access cycle is counted after the
       clear

Model checking
--------------

The commit protocol of the command engine is checked in Murphi
(``dv/murphi/flow_commit.m``, run by ``make model``). The model has two ways
of two slots, three keys of one tenant, a command queue of two, a write log
of two, a pipe of two slots from the engine to the RAM stage and an age stage
of two writes behind it. The keys are hashed so that they collide: keys 1
and 2 share slot 0 of both ways, and keys 2 and 3 share both candidates, so a
third INSERT needs a move. Every script of three commands (INSERT, UPDATE or
DELETE of any key) is explored, from an empty table and from a table that
already holds keys 1 and 2 in key 3's candidates, with one sweeper removal of
any valid slot at any time. The search goes two moves deep at this size. Two
more runs hold one stream from the start with an earlier event or response
that is never taken, the event stream from the empty table and the response
stream from the loaded one.

Each part steps on its own: intake, the issue of each pass or write into the
pipe (in any order, as admission may delay any of them), the RAM stage, the
age stage, the sweeper, both kinds of commit, and the drain of the response
and event streams. A lookup reads all ways in one RAM-stage cycle, so the
model checks its property in every state instead of carrying lookups through
the pipe. A pass result that its owner does not expect is an error. The
model checks that:

* a key whose INSERT has landed, and whose DELETE or removal has not, is in
  at least one slot, so a lookup never misses it;
* a key sits in two slots only while writes are in flight, and a quiet table
  holds exactly the committed keys;
* every INSERT, UPDATE and DELETE decides as a dictionary would;
* commands commit once each and in order, and a removal clears only the
  entry whose age entry the sweeper read;
* a held event stream does not stop commands, and a held response stream
  does not stop the removal;
* every state can still reach the end of its script.

The model passes with 5,398,894 states in about three minutes on two
threads, and the two runs with a held stream pass with 490,101 more. Six
variants that each drop one rule fail as expected:

.. list-table::
   :header-rows: 1

   * - variant
     - rule dropped
     - failure found
   * - ``flow_commit_no_replay``
     - a stale pass is repeated
     - an INSERT answers EXISTS for a key removed after its pass
   * - ``flow_commit_no_window``
     - a pass older than the log window is repeated
     - an INSERT answers EXISTS after a move and a removal pushed the write
       out of the log
   * - ``flow_commit_removal_since_pass``
     - a removal is checked against every write since the sweeper's read
     - the next occupant of a slot whose entry was deleted is removed
   * - ``flow_commit_early``
     - a commit waits until every write of the commit before it has entered
       the pipeline
     - an INSERT answers EXISTS for a key removed just before it
   * - ``flow_commit_turn_held_events``
     - a removal that waits for event space does not hold the turn
     - the removal keeps the turn after a command, and the commands behind
       it never commit
   * - ``flow_commit_turn_held_responses``
     - a command that waits for response space does not hold the turn
     - the head command keeps the turn, and the removal never commits

The first run found one more fault, fixed in the design before the variants
were written. A search that ends at a free candidate can still have passes of
later nodes in the pipeline, and their results reached a search that no
longer expected them. Every pass of a search now carries an epoch bit that
flips at the end of the search, and results of an earlier epoch are dropped.
One bit is enough because the next search cannot end before the passes of
the previous one have returned.

These rules follow from the model, and the design keeps them:

* a write takes its place in the write log, and its write sequence number,
  when it is handed to the pipeline, because only then is its order against
  passes fixed;
* a pass is stale when a write numbered above the count at its issue hit one
  of its four candidates, or when more writes than the log holds were issued
  since;
* a removal is dropped when any write numbered above its sweeper count hit
  its slot, whether before or after its own pass;
* a dropped removal does not wait for event space and takes no sequence
  number;
* a commit starts only when every write of the commit before it has entered
  the pipeline;
* a command or removal that waits for room in its own stream does not hold
  the turn.

The model leaves out more than one tenant, aging itself (the sweeper's
removals are drawn at random) and searches deeper than two moves. The
search order is checked against the reference model in simulation instead.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - lookups per cycle, no commands, any mix of tenants with credits,
       over 100,000 cycles
     - at least ``1 - 1 / SWEEP_INTERVAL``, and 1 with sweeping off
   * - request handshake to result TVALID, no queueing
     - at most 12 cycles
   * - fill with random keys, one tenant and all tenants
     - at least 95% of the slots taken before the first FULL
   * - INSERTs of new random keys with no lookups, table filled from 0% to
       80%
     - one per 16 cycles on average
   * - lookup rate with commands backlogged
     - falls by no more than the update share,
       ``CMD_WEIGHT / (LOOKUP_WEIGHT + CMD_WEIGHT)``
   * - aging
     - the bounds of Aging, every removal reported exactly once
