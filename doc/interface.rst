Swellendam-LPM interface specification
======================================

Swellendam-LPM looks up a 128-bit key in one tenant's routing table and
returns the next hop of the longest matching prefix. Each tenant has a table
per address family made of 64-byte hash buckets in off-chip memory, and one
small Bloom filter per active prefix length on chip. A lookup tests every
active length's filter at once and reads buckets only for the lengths whose
filters answer, longest first. This document specifies everything that is
seen at the ports and registers. The microarchitecture is described in the
design document (``doc/design.rst``).

Builds
------

The top module ``swl_lpm`` has one parameter, ``Build``, of type
``swl_lpm_pkg::build_e``.

.. list-table::
   :header-rows: 1

   * - figure
     - ``BuildLarge``
     - ``BuildSmall``
   * - tenants ``T``
     - 16
     - 4
   * - filter banks ``NB`` (active lengths per family)
     - 32
     - 16
   * - filter words per bank (64 bits each)
     - 4,096
     - 1,024
   * - lookup contexts ``C``
     - 512
     - 256
   * - outstanding reads ``R``
     - 512
     - 256
   * - AXI data width, beats per bucket
     - 512, 1
     - 256, 2
   * - ARID width
     - 9
     - 8
   * - update contexts ``U``
     - 32
     - 16
   * - maximum probe budget ``B_MAX``
     - 32
     - 16

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (320 MHz). ``rst_ni`` is an
active-low asynchronous reset whose release is synchronized inside the block
over two clock edges. While the internal reset is asserted no port accepts a
transfer: the lookup TREADY, the credit ready, the update TREADY, APB PREADY,
RREADY and BREADY are low, and every valid output is low. The ready outputs
come from flops, so they rise on the third rising edge after ``rst_ni``
rises. No port needs a longer initialization period; a partner simply waits
for ready.

A reset in the middle of traffic discards everything the block holds:
lookups in flight and queued, reads outstanding at the memory, results not
yet sent, credits, update commands and their responses, epoch switch drains,
statistics and all configuration. The AXI4 memory subordinate and the
partners of the lookup, result, credit and update streams must be reset
together with the block, because a response to a request from before the
reset would otherwise reach a block that no longer expects it. After the
reset the block is in the same state as after power-up.

The APB requester need not be reset with the block. An access whose PSEL is
high when the internal reset ends is taken up in the first cycle after the
reset as if that were its setup cycle, so PREADY rises two cycles later and
a write in it takes effect after the reset.

An update command that had no response may have written part of its
buckets, always in the order of the update ordering rules, so every bucket
still reads as the state before or after the command. Software sends such a
command again, and a repeated DELETE may then answer ``UpdErrNotFound``.

Ports
-----

``IdW`` is the ARID width and ``DW`` the AXI data width of the build.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_lookup_tvalid_i``, ``s_lookup_tready_o``
     - in, out
     - 1
     - lookup request handshake
   * - ``s_lookup_tdata_i``
     - in
     - 160
     - lookup request, ``lookup_req_t``
   * - ``ingress_space_o``
     - out
     - ``T``
     - bit ``t`` is high when tenant ``t``'s ingress queue can take two more lookups
   * - ``m_result_tvalid_o``, ``m_result_tready_i``
     - out, in
     - 1
     - result handshake
   * - ``m_result_tdata_o``
     - out
     - 64
     - result, ``result_t``
   * - ``credit_valid_i``, ``credit_ready_o``
     - in, out
     - 1
     - result credit handshake
   * - ``credit_tenant_i``
     - in
     - 4
     - tenant that receives the credits
   * - ``credit_count_i``
     - in
     - 8
     - number of results the consumer can take
   * - ``s_update_tvalid_i``, ``s_update_tready_o``, ``s_update_tdata_i``
     - in, out, in
     - 1, 1, 384
     - update command stream, ``update_cmd_t``
   * - ``m_update_tvalid_o``, ``m_update_tready_i``, ``m_update_tdata_o``
     - out, in, out
     - 1, 1, 32
     - update response stream, ``update_rsp_t``
   * - ``m_axi_ar*``
     - out
     - ID ``IdW``, address 40
     - AXI4 read address: ``arvalid``, ``arready`` (in), ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``
   * - ``m_axi_r*``
     - in
     - ID ``IdW``, data ``DW``
     - AXI4 read data: ``rvalid``, ``rready`` (out), ``rid``, ``rdata``, ``rresp``, ``rlast``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out, out, in
     - ID 5, data ``DW``
     - AXI4 write channels of the update engine
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 16-bit address, 32-bit data
     - APB4 request
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``ERR_STATUS & IRQ_MASK`` non-zero

Packed structs are numbered with the first field in the most significant
bits, as in ``swl_lpm_pkg``. Reserved fields must be written as zero and are
sent as zero.

Lookups
-------

Request
~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 127:0
     - ``key``
     - IPv6 address, or IPv4 address in bits 127:96 with bits 95:0 zero
   * - 143:128
     - ``tag``
     - returned with the result
   * - 147:144
     - ``tenant``
     - tenant number, below ``T``
   * - 148
     - ``family``
     - 0 for IPv4, 1 for IPv6
   * - 159:149
     - reserved
     -

``s_lookup_tready_o`` is low only during reset and when the ingress queue of
the tenant named by the offered request is full (it holds four lookups). A
request whose tenant is ``T`` or above (possible only in the small build) is
accepted and dropped without a result, and it sets ``ERR_STATUS.BAD_TENANT``.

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
   * - 20
     - ``family``
     - the request's family
   * - 22:21
     - ``status``
     - 0 HIT, 1 DEFAULT, 2 MISS, 3 ERROR
   * - 30:23
     - ``length``
     - matched prefix length for HIT, otherwise 0
   * - 54:31
     - ``nexthop``
     - next hop for HIT and DEFAULT, otherwise 0
   * - 63:55
     - reserved
     -

Every accepted lookup of a tenant below ``T`` produces exactly one result.
Results of one tenant leave in the order in which its requests were accepted.
The order between tenants is free. TVALID and TDATA stay steady until TREADY.

Result credits
~~~~~~~~~~~~~~

Each tenant has a credit counter of 16 bits, zero after reset. A credit
transfer (``credit_valid_i`` and ``credit_ready_o`` high) adds
``credit_count_i`` to the counter of ``credit_tenant_i``. A result of a tenant
is offered only while its counter is non-zero, and its handshake takes one
credit. A credit transfer and a result handshake of the same tenant in one
cycle both count: the new value is the old one plus the transfer minus one.
A value above 65,535 saturates at 65,535 and sets
``ERR_STATUS.CREDIT_OVERFLOW``. A transfer naming a tenant of ``T`` or above
is ignored. ``credit_ready_o`` is low during reset and high at all other
times, so a consumer must hold its credit transfer until it sees ready.

A tenant without credits keeps its lookups in flight and stops admitting new
ones once its contexts are used up. Other tenants are not affected, since
results are chosen in round-robin order among the tenants whose oldest
lookup is decided and which hold a credit.

Lookup procedure
----------------

Configuration of a lookup
~~~~~~~~~~~~~~~~~~~~~~~~~

A lookup is stamped at admission with its tenant's active configuration bank
and uses that bank until it completes. The lookup is *disabled* when
``CTRL.ENABLE`` or the tenant's ``TENANT_CTRL.ENABLE`` is clear at admission.
A disabled lookup makes no read and completes with status ERROR.

Slots and candidates
~~~~~~~~~~~~~~~~~~~~

The bank's family block holds ``NB`` slot lengths. Valid slots come first,
with strictly decreasing lengths, so slot 0 is the longest. For each valid
slot ``j`` with length ``L`` the hash ``h`` of the key for ``L`` is computed
(see Hash). Slot ``j`` is a *candidate* when bits ``h[17:12]``,
``h[23:18]`` and ``h[29:24]`` are all set in filter word
``region_base | (h[11:0] & (2^region_log2 - 1))`` of filter bank ``j``. Bit
``b`` of a filter word is its bit of weight ``2^b``.

Rounds and reads
~~~~~~~~~~~~~~~~

Candidates are probed in rounds of ``budget`` candidates (the bank's
``BUDGET``), in slot order. Each candidate of a round makes one primary read
of its bucket at byte address ``table_base | ((h[63:30] & (2^table_log2 -
1)) << 6)``. Every read of a round is made, even after the lookup has been
decided. A candidate resolves as:

* ERROR when the read returns a response other than OKAY on any beat,
  whatever the bucket holds;
* HIT when a valid entry of the bucket matches;
* otherwise, when the header's overflow-valid bit is set, one overflow read
  of bucket ``overflow_ptr`` follows. It is made only when the bucket's byte
  address lies in the tenant's memory window; a pointer outside the window
  resolves the candidate as ERROR with no read and sets
  ``ERR_STATUS.OVERFLOW_WINDOW``. The overflow bucket resolves the candidate
  as HIT on a match, ERROR on an error response and MISS otherwise. Its own
  overflow pointer is never followed;
* MISS otherwise.

The next round is made only when every candidate of the current round has
resolved as MISS. The number of reads of a lookup is therefore a function of
the tables: the primaries of every round made, plus one overflow read for
each of them that found no match, returned OKAY and had an overflow pointer
inside the window.

Decision
~~~~~~~~

The result is given by the first candidate, in slot order, that did not
resolve as MISS: HIT with its entry's length and next hop, or ERROR. When
every candidate missed, or there is no candidate, the result is DEFAULT with
the bank's default next hop if the bank's default route is valid, and MISS
otherwise. Note that a /0 prefix in an active slot of length 0 is an ordinary
entry and gives HIT with length 0.

An entry matches the candidate when its header valid bit is set and its
tenant, length and prefix equal the lookup's tenant, the slot's length and
the key masked to that length (IPv4 compares key bits 127:96 with the 32-bit
prefix). When several entries of one bucket match, the lowest entry wins.

Hash
----

The hash of key ``k`` for length ``L`` and family ``f`` is

``h = H3(M, x) ^ salt``, with ``x = {k & mask(L), L, f}``,

a 137-bit vector in which ``x[136]`` is key bit 127, ``x[8:1]`` is the
length and ``x[0]`` is the family. ``mask(L)`` keeps the ``L`` most
significant key bits. ``H3(M, x)`` is the XOR of the matrix rows ``M[i]``
for every set bit ``x[i]``. The 137 rows of 64 bits are shared by all
tenants. ``salt`` is the bank's salt for the family. The same definition is
given by the functions ``prefix_mask``, ``hash_input`` and ``h3`` of
``swl_lpm_pkg``.

Memory
------

Read requests
~~~~~~~~~~~~~

Every read is one 64-byte aligned bucket: ``ARLEN`` is ``beats - 1``,
``ARSIZE`` the full bus width, ``ARBURST`` INCR, ``ARCACHE`` 0011 and
``ARPROT`` 000. ARID is the read's tracker slot. An overflow read reuses the
slot, and so the ARID, of its primary. The subordinate may return reads of
different IDs in any order and, in the small build, interleave their beats.
RREADY is always high after reset. The block assumes that memory is
single-copy atomic for each aligned 32 bytes.

Bucket format
~~~~~~~~~~~~~

Byte ``n`` of a bucket is bits ``8n+7:8n`` of the 512-bit bucket, which is
beat 0 followed by beat 1 in the small build. Multi-byte fields are little
endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - 0 to 7
     - header: bits 3:0 entry valid, bit 4 overflow valid, bits 38:5
       overflow pointer (a bucket index, byte address divided by 64), bits
       63:39 zero
   * - 8 to 55
     - IPv4: four 12-byte entries at bytes 8, 20, 32 and 44. IPv6: two
       24-byte entries at bytes 8 and 32
   * - 56 to 63
     - zero

.. list-table:: Entry layout, bits from the entry's first byte
   :header-rows: 1

   * - field
     - IPv4 bits
     - IPv6 bits
   * - prefix (bits below the length zero)
     - 31:0
     - 127:0
   * - length
     - 39:32
     - 135:128
   * - tenant
     - 43:40
     - 139:136
   * - reserved
     - 71:44
     - 167:140
   * - next hop
     - 95:72
     - 191:168

The IPv4 prefix holds the address with its first bit in bit 31. A length of
255 marks a deleted entry and never matches.

Registers
---------

The APB4 port has a 16-bit byte address and 32-bit data. Every access takes
one wait state: PREADY is asserted in the second cycle of the access phase.
Writes must have all four PSTRB bits set. PPROT is ignored. PSLVERR is
returned, and nothing changes, for the cases listed under each register and
for:

* any access to an address that is not listed, including addresses that are
  not a multiple of four (reads then return zero);
* a write to a read-only register;
* a write with a PSTRB other than 1111.

Reserved bits of a register are ignored on writes and read as zero. A log2
field keeps any value written, and only the configuration checks judge it.
The conditions for PSLVERR are sampled in the first access cycle, and an
accepted write takes effect at the end of that cycle.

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
     - 7:0 ``T``, 15:8 ``NB``, 16 small build, 31:24 version 1
   * - 0x0004
     - ``CTRL``
     - RW
     - 0 ``ENABLE``, engine enable
   * - 0x0008
     - ``STATUS``
     - RO
     - 0 ``IDLE`` (no lookup in flight), 1 ``ENABLE``
   * - 0x000C
     - ``ERR_STATUS``
     - RW1C
     - sticky causes: 0 ``CREDIT_OVERFLOW``, 1 ``READ_RESP``, 2
       ``OVERFLOW_WINDOW``, 3 ``DRAIN_DONE``, 4 ``UPDATE``, 5 ``BAD_TENANT``
   * - 0x0010
     - ``IRQ_MASK``
     - RW
     - 5:0, one bit per cause
   * - 0x0014
     - ``ERR_TENANT``
     - RO
     - 3:0, tenant of the most recent error event
   * - 0x0018
     - ``UPDATE_WEIGHT``
     - RW
     - 7:0, DRR weight of the update engine (0 acts as 1)
   * - 0x001C
     - ``DRAIN_BUSY``
     - RO
     - bit per tenant, an epoch switch is draining
   * - 0x0020
     - ``SHARED_IN_USE``
     - RO
     - 9:0, contexts charged to the shared pool
   * - 0x0400 + 8i
     - ``MATRIX_LO[i]``
     - RW
     - bits 31:0 of matrix row ``i``, ``i`` from 0 to 136
   * - 0x0404 + 8i
     - ``MATRIX_HI[i]``
     - RW
     - bits 63:32 of matrix row ``i``

A write to the matrix returns PSLVERR while ``CTRL.ENABLE`` is set or
``STATUS.IDLE`` is clear. Reset values are zero, except ``UPDATE_WEIGHT``,
which is 1.

Live tenant registers
~~~~~~~~~~~~~~~~~~~~~

Tenant ``t`` has these at ``0x1000 + 0x40 t``. They are used by the datapath
as soon as they are written.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``TENANT_CTRL``
     - RW
     - 0 ``ENABLE``, 1 ``ACTIVE_BANK``
   * - 0x04
     - ``WEIGHT``
     - RW
     - 7:0, DRR weight in read beats per round (0 acts as 1), reset 1
   * - 0x08
     - ``GUARANTEE``
     - RW
     - 9:0, guaranteed contexts
   * - 0x0C
     - ``SHARED_MAX``
     - RW
     - 9:0, most contexts taken from the shared pool
   * - 0x10
     - ``WINDOW_LO``
     - RW
     - 31:6, bits 31:6 of the window base
   * - 0x14
     - ``WINDOW_HI``
     - RW
     - 7:0, bits 39:32 of the window base
   * - 0x18
     - ``WINDOW_LOG2``
     - RW
     - 5:0, log2 of the window size in bytes, 6 to 40
   * - 0x1C
     - ``CHARGED``
     - RO
     - 9:0, contexts charged to the guarantee
   * - 0x20
     - ``TENANT_STATUS``
     - RO
     - 0 bank 0 in use, 1 bank 1 in use, 2 drain busy

A bank is *in use* while a lookup stamped with it is in flight. The
following writes return PSLVERR:

* ``TENANT_CTRL`` that changes ``ACTIVE_BANK`` while ``ENABLE`` is set, or in
  the same write that sets it;
* ``TENANT_CTRL`` that sets ``ENABLE`` from 0 when the tenant's window or the
  bank named by ``ACTIVE_BANK`` fails a configuration check;
* ``WINDOW_LO``, ``WINDOW_HI`` and ``WINDOW_LOG2`` while ``ENABLE`` is set
  or while either bank of the tenant is in use, so that the window an
  overflow pointer is checked against never changes under a lookup;
* ``GUARANTEE`` that raises the value, unless the sum over all tenants of
  the larger of the guarantee (the new value for this tenant) and
  ``CHARGED``, plus ``SHARED_IN_USE``, is at most ``C``.

An epoch switch inverts ``ACTIVE_BANK`` also while ``ENABLE`` is set (see
Epoch switches).

Contexts are taken from the guarantee while ``CHARGED`` is below
``GUARANTEE``. Otherwise a context is taken from the shared pool while the
tenant holds fewer shared contexts than ``SHARED_MAX`` and the pool is not
used up. The pool holds ``C`` minus the sum, over all tenants, of the larger
of ``GUARANTEE`` and ``CHARGED``. A context returns to where it was taken
from.

Configuration banks
~~~~~~~~~~~~~~~~~~~

Tenant ``t``'s bank ``b`` starts at ``0x4000 + 0x400 t + 0x200 b``. It holds
one block per family at offset ``0x80 f`` and the budget at offset 0x100.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
   * - 0x00 + 4w
     - ``LENGTHS[w]``
     - byte ``s`` is the length code of slot ``4w + s``; 255 marks an unused slot
   * - 0x20
     - ``REGION``
     - 11:0 base word, 19:16 log2 of the region size in words
   * - 0x24
     - ``TABLE_LO``
     - 31:6, bits 31:6 of the table base address
   * - 0x28
     - ``TABLE_HI``
     - 7:0, bits 39:32 of the table base address
   * - 0x2C
     - ``TABLE_LOG2``
     - 5:0, log2 of the number of buckets, 0 to 34
   * - 0x30
     - ``SALT_LO``
     - salt bits 31:0
   * - 0x34
     - ``SALT_HI``
     - salt bits 63:32
   * - 0x38
     - ``DEFAULT``
     - 31 valid, 23:0 next hop
   * - 0x100
     - ``BUDGET``
     - 5:0, probe budget, 1 to ``B_MAX``

The small build has 16 slots, so only ``LENGTHS[0]`` to ``LENGTHS[3]`` exist.
Every field resets to zero except the length codes, which reset to 255. A
write to a bank returns PSLVERR while the bank is in use, while it is the
active bank of an enabled tenant, or while the tenant's drain is busy.

Configuration checks
~~~~~~~~~~~~~~~~~~~~

A bank and window pass when all of these hold:

* the window's log2 size is 6 to 40 and its base is aligned to its size;
* in each family, valid slots come first, their lengths strictly decrease,
  and no length exceeds 32 for IPv4 or 128 for IPv6;
* for each family with a valid slot: the region's log2 size is at most
  log2 of the words per bank, its base is aligned to its size and the region
  ends inside the bank; the table's log2 size is at most 34, its base is
  aligned to its size (64 bytes a bucket), and the table lies inside the
  window;
* when both families have a valid slot, their regions do not overlap.
  Their tables must not overlap either, but that is left to software and is
  not checked;
* the budget is 1 to ``B_MAX``.

Statistics
~~~~~~~~~~

Tenant ``t`` has five 48-bit counters at ``0x8000 + 0x40 t``. Each counter
has a LO word (bits 31:0) at its offset and a HI word (bits 47:32, in bits
15:0) four bytes above it. Counters are zero after reset and wrap to zero
after 2^48 - 1.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - counts
   * - 0x00, 0x04
     - ``LOOKUPS``
     - RO
     - lookups of the tenant admitted, disabled lookups included
   * - 0x08, 0x0C
     - ``READS``
     - RO
     - bucket reads of the tenant's lookups, primary and overflow, one per AR
       handshake
   * - 0x10, 0x14
     - ``FP_READS``
     - RO
     - reads of candidates that resolved as MISS: one for a primary read, two
       when an overflow read followed it
   * - 0x18, 0x1C
     - ``ADM_STALL``
     - RO
     - cycles in which the tenant had a lookup queued and no context could be
       charged to it
   * - 0x20, 0x24
     - ``CREDIT_STALL``
     - RO
     - cycles in which the tenant's oldest lookup was decided and the tenant
       had no credit
   * - 0x28
     - ``STAT_CLEAR``
     - WO
     - 0 ``CLEAR``: writing 1 clears the tenant's five counters. Reads return
       zero

A read of a LO word returns bits 31:0 and, in the same cycle, copies bits
47:32 of that counter into the counter's own holding register. A read of the
HI word returns the holding register. Software reads LO and then HI and gets
one 48-bit value, even when the counter carries into bit 32 in between and
when reads of other counters come between the two. A HI read returns bits
47:32 as they were at the last LO read of the same counter, or zero when
there was none since reset. For example, with the counter at
0x0000_FFFF_FFFF, a LO read returns 0xFFFF_FFFF, and a HI read after any
number of further events still returns 0x0000.

A read returns the count as of its first access cycle, which includes every
event up to two cycles before that cycle. A write of ``STAT_CLEAR`` with bit
0 set takes effect at the end of its first access cycle. An event that
reaches the counter in that same cycle is counted after the clear, so the
counter then holds 1 (or 2 for ``FP_READS``). The holding registers are not
cleared. Writes to the counter words return PSLVERR, as for every read-only
register.

Epoch switches
~~~~~~~~~~~~~~

An ``EPOCH_SWITCH`` command asks to make the tenant's shadow bank, the one
that ``ACTIVE_BANK`` does not name, the active bank. Its status is
``UpdErrDrainBusy`` while the tenant's drain is busy. Otherwise it is
``UpdErrConfig`` when either of these holds:

* the shadow bank and the tenant's window fail the configuration checks;
* for a family, the shadow bank's filter region overlaps the active bank's
  region of the same family, and some slot ``j`` has different length codes
  in the two banks (which includes a slot that is valid in one bank only).

Otherwise the status is ``UpdOk``, and ``ACTIVE_BANK`` is inverted at the
end of one cycle. Lookups admitted up to that cycle use the old bank, and
later ones the new bank. A switch works the same way for a disabled tenant.
Regions of the other family are not compared, so software must keep a new
region clear of the other family's active region itself.

An accepted switch sets the tenant's bit of ``DRAIN_BUSY`` (and
``TENANT_STATUS`` bit 2) together with the flip. The bit is cleared once
the old bank is no longer in use, and no earlier than four cycles after the
flip, and its clearing sets ``ERR_STATUS.DRAIN_DONE`` with the tenant in
``ERR_TENANT``. Drains that end together are cleared one per cycle, the
lowest tenant first. While the bit is set, writes to either bank of the
tenant return PSLVERR and a further switch of the tenant gets
``UpdErrDrainBusy``. Note that a tenant whose lookups cannot complete, for
example one out of credits, keeps its drain busy until they do.

A switch is never decided in the first access cycle of an APB access, the
cycle in which a write is checked and takes effect, and waits one cycle
instead. An APB write and a switch that arrive together are therefore
ordered with the write first, and the switch's checks see what the write
changed. An APB access whose first access cycle comes after the flip sees the
new ``ACTIVE_BANK`` and ``DRAIN_BUSY``.

Errors and interrupt
--------------------

.. list-table::
   :header-rows: 1

   * - cause
     - set by
     - effect on the lookup
   * - ``CREDIT_OVERFLOW``
     - a credit transfer that saturates a counter
     - none
   * - ``READ_RESP``
     - a lookup read with a response other than OKAY
     - that candidate resolves as ERROR
   * - ``OVERFLOW_WINDOW``
     - an overflow pointer outside the tenant's window
     - that candidate resolves as ERROR
   * - ``DRAIN_DONE``
     - the end of an epoch switch drain
     - none
   * - ``UPDATE``
     - an update command that retires with an error
     - none
   * - ``BAD_TENANT``
     - a lookup request naming a tenant of ``T`` or above
     - the request is dropped

Each cause sets its bit of ``ERR_STATUS`` and records the tenant in
``ERR_TENANT``. When several causes arrive in one cycle, the tenant of the
lowest cause bit is recorded. ``READ_RESP`` and ``OVERFLOW_WINDOW`` are
raised by every read concerned, including reads of a lookup that was already
decided. ``UPDATE`` is raised once for every command that retires with an
error status, and ``DRAIN_DONE`` once for every drain. A cause that arrives
in the cycle of its write-1-to-clear stays set. ``irq_o`` is high while
``ERR_STATUS & IRQ_MASK`` is non-zero.

Updates
-------

The update engine is not built yet. Until it is, ``s_update_tready_o`` and
``m_update_tvalid_o`` stay low, the write channels are idle, and filter
words can only be loaded by a testbench. The formats below are fixed.

.. list-table:: Update command, ``update_cmd_t``
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - ``op``: 1 ADD, 2 DELETE, 3 FILTER_WRITE, 4 EPOCH_SWITCH
   * - 19:4
     - ``tag``
   * - 23:20
     - ``tenant``
   * - 24
     - ``family``
   * - 152:25
     - ``prefix``
   * - 160:153
     - ``length``
   * - 184:161
     - ``nexthop``
   * - 218:185
     - ``bucket``, the primary bucket index
   * - 252:219
     - ``spare_bucket``
   * - 253
     - ``spare_valid``
   * - 317:254
     - ``filter_data``
   * - 329:318
     - ``filter_word``
   * - 334:330
     - ``filter_bank``
   * - 335
     - ``filter_valid``
   * - 383:336
     - reserved

.. list-table:: Update response, ``update_rsp_t``
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - ``tag``
   * - 19:16
     - ``tenant``
   * - 23:20
     - ``status``, ``update_status_e``
   * - 27:24
     - ``step`` that failed
   * - 31:28
     - reserved

Update ordering rules
~~~~~~~~~~~~~~~~~~~~~

The update engine will keep these rules, which the tests of its change
check:

* A new entry is written with its valid bit clear, and the header bit is set
  only after that write's response. A new overflow bucket is written whole
  before the primary's header links it.
* A filter word is written at the command's retirement, after every bucket
  write response of that command and of all earlier commands, and the
  response follows in command order.
* A DELETE clears its valid bit, and after that write's response overwrites
  the entry's length with 255. It does so only after its retirement turn has
  come and every lookup of the tenant admitted before that turn has been
  decided. Otherwise a lookup filtered before an earlier ADD of a longer
  prefix retired could find neither the old nor the new route.
* An ADD that uses its spare overflow bucket writes it only after every
  earlier command has received its last write response, because a DELETE
  still in flight may be emptying the same bucket under another primary.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two lookups read one bucket
     - both reads are made; their order at the memory is free
   * - a credit transfer and a result of one tenant in one cycle
     - both count
   * - APB write to a bank in use or active
     - PSLVERR, nothing changes
   * - APB write to ``WEIGHT``, ``GUARANTEE`` or ``SHARED_MAX`` under traffic
     - used from the next arbitration on
   * - ``TENANT_CTRL.ENABLE`` cleared with lookups in flight
     - those lookups complete with their bank; later ones are disabled
   * - a filter word written while a lookup reads it
     - a lookup whose filter read comes after the write sees the new word
   * - results of several tenants ready in one cycle
     - round-robin among the tenants with a credit
