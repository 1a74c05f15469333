Swellendam-LPM interface specification
======================================

Swellendam-LPM looks up a 128-bit key in one tenant's routing table and
returns the next hop of the longest matching prefix. Each tenant has a table
per address family made of 64-byte hash buckets in off-chip memory, and one
small Bloom filter per active prefix length on chip. A lookup tests every
active length's filter at once and reads buckets only for the lengths whose
filters answer, longest first. This document specifies everything that is
seen at the ports and registers. The microarchitecture is described in the
Swellendam-LPM microarchitecture document.

Builds
------

The top module ``swl_lpm`` has one parameter, ``Build``, of type
``swl_lpm_pkg::build_e``. The reduced build is the one that is laid out. It
has every unit and both kinds of memory macro, and is not meant for a
product.

.. list-table::
   :header-rows: 1

   * - figure
     - ``BuildLarge``
     - ``BuildSmall``
     - ``BuildReduced``
   * - tenants ``T``
     - 16
     - 4
     - 2
   * - filter banks ``NB`` (active lengths per family)
     - 32
     - 16
     - 8
   * - filter words per bank (64 bits each)
     - 4,096
     - 1,024
     - 256
   * - lookup contexts ``C``
     - 512
     - 256
     - 128
   * - outstanding reads ``R``
     - 512
     - 256
     - 128
   * - AXI data width, beats per bucket
     - 512, 1
     - 256, 2
     - 256, 2
   * - ARID width
     - 9
     - 8
     - 7
   * - update contexts ``U``
     - 32
     - 16
     - 16
   * - maximum probe budget ``B_MAX``
     - 32
     - 16
     - 8

Clock and reset
---------------

Every port is synchronous to ``clk_i`` (320 MHz). ``rst_ni`` is an
active-low asynchronous reset whose release is synchronized inside the block
over two clock edges. While the internal reset is asserted no port accepts a
transfer: the lookup TREADY, the credit ready, the update TREADY, RREADY and
BREADY are low, APB PREADY is low from the first rising edge in reset (see
below), and every valid output is low. The ready outputs rise on the third
rising edge after ``rst_ni`` rises. The lookup TREADY also depends on the
request offered, so it can fall in the cycle in which a request of a tenant
with a full ingress queue is offered (see Request). No port needs a longer
initialization period, and a partner simply waits for ready.

A reset in the middle of traffic discards everything the block holds:
lookups in flight and queued, reads outstanding at the memory, results not
yet sent, credits, update commands and their responses, epoch switch drains,
statistics and all configuration. The AXI4 memory subordinate and the
partners of the lookup, result, credit and update streams must be reset
together with the block, because a response to a request from before the
reset would otherwise reach a block that no longer expects it. After the
reset the block is in the same state as after power-up.

The APB requester and the receiver of ``irq_o`` need not be reset with the
block, so PREADY, PSLVERR, PRDATA and ``irq_o`` change only at rising edges
of ``clk_i``, in reset as at any other time. When ``rst_ni`` falls between
two edges they keep their values until the next edge, and a transfer whose
PREADY is already high completes there with the data it showed. From the
first rising edge at which ``rst_ni`` is low until the internal reset ends,
PREADY, PSLVERR and ``irq_o`` are low and PRDATA is zero. An access whose
PSEL is high when the internal reset ends is taken up in the first cycle
after the reset as if that were its setup cycle, so PREADY rises two cycles
later and a write in it takes effect after the reset.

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

Results are chosen for the output at most one per cycle, and at most two
chosen results wait ahead of the one being chosen. A tenant is *ready*
while its oldest lookup whose result has not been chosen is decided and its
counter exceeds the number of its results chosen and not yet sent. The
choice is round robin among the ready tenants, except for tenants that were
idle. A tenant is marked when one of its lookups takes a context while
every earlier lookup of the tenant already has its result chosen. A marked
ready tenant is chosen ahead of the round-robin order, and its mark is
cleared when it is chosen. Two marked tenants are never chosen one after
the other while an unmarked tenant is ready. From the cycle in which it is
ready, a marked tenant is chosen after at most 2E + 1 choices of other
tenants, where E is the number of other marked tenants that are ready, so
after at most one when it is the only one. An unmarked tenant is chosen
after at most 2T - 1 choices of other tenants.

A tenant without credits keeps its lookups in flight and stops admitting new
ones once its contexts are used up. Other tenants are not affected, since a
tenant without a credit is never ready.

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
RREADY is high after reset except in cycles in which the block makes room
in its decision path for a lookup decided without a read. Such a cycle comes
only while a lookup that needs no read is between its request handshake and
its result, and in any ``n`` consecutive cycles RREADY is low in at most
``4 + ceil(n / 4)`` of them. A burst of such lookups can therefore take up
to four cycles back to back, and over long windows at most a quarter. The block assumes that
memory is single-copy atomic for each aligned 32 bytes.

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
The one exception is a ``TENANT_CTRL`` write that sets ``ENABLE`` from 0,
which compares the tenant with every other tenant (see Isolation checks)
and is answered with PREADY in the ``T + 4``-th cycle of its access phase
at the latest, or in the ``2T + 8``-th when an epoch switch was being
checked as it arrived (see Epoch switches).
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
     - 7:0 ``T``, 15:8 ``NB``, 16 small build, 27:24 minor and 31:28 major release number, reading 1.0
   * - 0x0004
     - ``CTRL``
     - RW
     - 0 ``ENABLE``, engine enable
   * - 0x0008
     - ``STATUS``
     - RO
     - 0 ``IDLE`` (no lookup holds a context), 1 ``ENABLE``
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
   * - 0x0024
     - ``CHECK_STATUS``
     - RO
     - the last refused configuration check, listed below
   * - 0x0400 + 8i
     - ``MATRIX_LO[i]``
     - RW
     - bits 31:0 of matrix row ``i``, ``i`` from 0 to 136
   * - 0x0404 + 8i
     - ``MATRIX_HI[i]``
     - RW
     - bits 63:32 of matrix row ``i``

A lookup holds a context from its admission until its result has been sent
and its last read has returned. Lookups waiting in an ingress queue hold
none, so ``STATUS.IDLE`` can be set while requests wait there. A write to
the matrix returns PSLVERR while ``CTRL.ENABLE`` is set or ``STATUS.IDLE``
is clear. Reset values are zero, except ``UPDATE_WEIGHT``,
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
  bank named by ``ACTIVE_BANK`` fails a configuration check or an isolation
  check;
* ``WINDOW_LO``, ``WINDOW_HI`` and ``WINDOW_LOG2`` while ``ENABLE`` is set,
  while either bank of the tenant is in use, or while an update command of
  the tenant is in flight, so that the window an overflow pointer or a
  command is checked against never changes under a lookup or a command;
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
from once the lookup's result has been sent and its last read has returned.
A read of ``CHARGED`` or ``SHARED_IN_USE`` whose first access cycle comes 8
or more cycles after the later of the result handshake and the last R beat
of that read shows the context returned, and so does ``STATUS.IDLE`` from 7
cycles on.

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
  window, taken as the window base with its bits below the window's size
  cleared (so a misaligned window base sets ``WINDOW`` alone);
* when both families have a valid slot, their regions do not overlap, and
  their tables do not overlap;
* the budget is 1 to ``B_MAX``.

A family's region and table *count* in a bank when the family has a valid
slot there. A region of base ``b`` and log2 size ``k`` covers words ``b``
to ``b + 2^k - 1`` of every filter bank, and two regions overlap when they
cover a common word. A table covers the bytes from its base to its base
plus ``64 x 2^log2`` minus one, a window the bytes from its base to its
base plus ``2^log2`` minus one, and two of them overlap when they cover a
common byte. For example, regions (0x100, 8) and (0x1FF, 0) overlap in
word 0x1FF, while (0x100, 8) and (0x200, 4) do not.

Isolation checks
~~~~~~~~~~~~~~~~

Tenants share the filter banks and the memory, so the register file keeps
every tenant's regions and window apart from the others'. A tenant *holds*
its window while its ``ENABLE`` is set or one of its update commands is in
flight. It *claims* the counting regions of its active bank while its
``ENABLE`` is set, and those of its old bank while its drain is busy. A
tenant passes the isolation checks when:

* its window overlaps no window held by another tenant (checked at the
  ``TENANT_CTRL`` write that sets ``ENABLE``);
* no counting region of the bank that is to become active overlaps a region
  claimed by another tenant, in either family;
* at an epoch switch, no counting region of the shadow bank overlaps the
  active bank's counting region of the other family.

A ``TENANT_CTRL`` write that sets ``ENABLE`` from 0 runs the first two
against the bank named by ``ACTIVE_BANK``, and returns PSLVERR when one
fails. An ``EPOCH_SWITCH`` runs the last two against the shadow bank, and
a failure gives ``UpdErrConfig``. The update engine refuses a filter word
that lies in a counting region of either bank of another tenant (see
Checks and statuses), and refuses ADD and DELETE of a tenant whose
``ENABLE`` is clear, so a tenant writes only words and buckets that no
other tenant can read.

``CHECK_STATUS`` records the last ``TENANT_CTRL`` write or ``EPOCH_SWITCH``
refused by a configuration or isolation check. It is zero after reset and
is overwritten by each such refusal. A switch refused with
``UpdErrDrainBusy`` does not change it.

.. list-table:: ``CHECK_STATUS``
   :header-rows: 1

   * - bits
     - field
   * - 0
     - ``WINDOW``, the window's log2 size or alignment
   * - 1
     - ``LENGTHS``, slot order or a length over the family's maximum
   * - 2
     - ``REGION``, a region's size, alignment or end
   * - 3
     - ``TABLE``, a table's size, alignment or placement in the window
   * - 4
     - ``FAMILY_OVERLAP``, the two families' regions or tables of the bank
   * - 5
     - ``BUDGET``
   * - 6
     - ``SHADOW_LENGTHS``, the shadow region overlaps the active region of
       the same family with different length codes
   * - 7
     - ``CROSS_FAMILY``, the shadow region overlaps the active region of
       the other family
   * - 8
     - ``TENANT_REGION``, a region claimed by another tenant
   * - 9
     - ``TENANT_WINDOW``, a window held by another tenant
   * - 19:16
     - the tenant checked
   * - 27:24
     - the lowest other tenant found by bit 8 or 9, zero otherwise
   * - 31
     - ``SWITCH``, set when an ``EPOCH_SWITCH`` was refused, clear for a
       ``TENANT_CTRL`` write

Every check that fails sets its bit, so several bits can be set at once.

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
     - cycles in which the tenant's oldest lookup whose result has not been
       chosen is decided and the tenant's credit counter does not exceed the
       number of its results chosen and not yet sent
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
``UpdErrConfig`` when either of these holds,

* the shadow bank and the tenant's window fail the configuration checks;
* for a family, the shadow bank's filter region overlaps the active bank's
  region of the same family, and some slot ``j`` has different length codes
  in the two banks (which includes a slot that is valid in one bank only).

or when the shadow bank fails an isolation check (see Isolation checks).
Otherwise the status is ``UpdOk``, and ``ACTIVE_BANK`` is inverted at the
end of one cycle. Lookups admitted up to that cycle use the old bank, and
later ones the new bank. A switch works the same way for a disabled tenant.
The checks of a switch may take up to ``T + 5`` cycles, during which no
other switch is decided. The switch and the ``TENANT_CTRL`` writes that set
``ENABLE`` share the checks, one at a time and in the order they arrive. An
enabling write that arrives while a switch is being checked waits until the
switch is decided, and a switch that arrives while an enabling write is
being checked waits until the write is answered. Neither can therefore hold
the other off for longer than one check, however often software repeats a
refused enabling write of another tenant. A write to the switching tenant's
own configuration banks or ``TENANT_CTRL``, its own enabling write included,
restarts the switch's checks instead, because it can change what they
compare, so software must not repeat such writes while that tenant's switch
is pending.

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

Software keeps the tables. It computes the hashes, keeps a counting filter
per filter word, and sends commands that name the bucket to change and,
where a filter word changes, the whole new word. The update engine reads
the bucket, decides, writes only the bytes that change, writes the filter
word and answers. Up to ``U`` ADDs and DELETEs hold an update context at once
(32 in the large build, 16 in the small one). With the response stream held,
the block accepts ``4U + 5`` commands (133 and 69) before
``s_update_tready_o`` falls. Commands start in command order, and a command
whose primary bucket is held by an earlier command in flight waits until
that command has its last write response. Responses leave in command
order, one per command.

Commands and responses
~~~~~~~~~~~~~~~~~~~~~~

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
     - ``tag``, as in the command
   * - 19:16
     - ``tenant``, as in the command
   * - 23:20
     - ``status``, ``update_status_e``
   * - 27:24
     - ``step``, ``update_step_e``, the step that failed (``UpdStepNone`` with
       ``UpdOk``)
   * - 31:28
     - reserved

The prefix is aligned as the lookup key (an IPv4 prefix in bits 127:96)
and must have its bits below the length zero, since it is written into the
entry as given and compared whole. ``m_update_tready_i`` low stalls only the update
engine. Every command retired with a status other than ``UpdOk`` sets
``ERR_STATUS.UPDATE`` and records its tenant.

.. list-table:: Commands
   :header-rows: 1

   * - op
     - effect
   * - ADD
     - Reads the primary bucket and, when its header links an overflow
       bucket, that bucket too. When a valid entry of the same tenant,
       length and prefix is found in either, its next hop is rewritten.
       Otherwise the entry goes into the lowest free entry of the primary,
       then of the overflow bucket. Otherwise, when no overflow bucket is
       linked and ``spare_valid`` is set, the spare becomes the overflow
       bucket with the entry in entry 0. Otherwise the command fails with
       ``UpdErrFull``.
   * - DELETE
     - Reads the primary and the linked overflow bucket, and removes the
       valid entry of the same tenant, length and prefix. An overflow bucket
       left without a valid entry is unlinked. No such entry gives
       ``UpdErrNotFound``.
   * - FILTER_WRITE
     - Writes the filter word only. ``filter_valid`` is ignored.
   * - EPOCH_SWITCH
     - When every earlier command has retired, asks the register file to
       flip the tenant's ``ACTIVE_BANK`` between two admissions. The
       register file runs the configuration checks and refuses the switch
       while the tenant's drain is busy.

An entry is free when its header valid bit is clear and its length byte is
255. Software must therefore write the length byte of every entry of a
table as 255 before it enables the tenant. A table filled with zeros reads
as full. An entry whose valid bit is clear but whose length is not 255 is
left alone, because a read torn between the two halves of the bucket could
pair it with a valid bit set later. That is the state a DELETE leaves when
its length write fails, and software repairs such a bucket itself.

An ADD or DELETE with ``filter_valid`` set writes its filter word after its
last write response, only when it succeeded, and in command order among the
commands of its tenant (see "Update ordering rules"). Filter words are
whole words, so software computes each from its counting filter in command
order. A word of a failed command is skipped, but later words are written
as sent, so software must rewrite every word that a failed command touched.

Checks and statuses
~~~~~~~~~~~~~~~~~~~

The checks in the first rows are made when the command starts. A command
that fails one changes nothing, makes no read and retires with the status
of the first failing row. Errors never stall later commands.

.. list-table::
   :header-rows: 1

   * - status
     - condition
     - step
   * - ``UpdErrOpcode``
     - ``op`` is not 1 to 4, or ``tenant`` is ``T`` or above
     - ``UpdStepCheck``
   * - ``UpdErrWindow``
     - ADD or DELETE of a tenant whose ``ENABLE`` is clear
     - ``UpdStepCheck``
   * - ``UpdErrConfig``
     - ADD or DELETE whose length exceeds 32 (IPv4) or 128 (IPv6)
     - ``UpdStepCheck``
   * - ``UpdErrWindow``
     - ADD or DELETE whose primary byte address (``bucket`` x 64) is outside
       the tenant's window
     - ``UpdStepCheck``
   * - ``UpdErrSpare``
     - ADD with ``spare_valid`` whose spare is outside the window, or inside
       the table of a family in either configuration bank of the tenant (a
       family counts in a bank when it has a valid slot there), whether the
       spare would be used or not
     - ``UpdStepCheck``
   * - ``UpdErrSpare``
     - ADD that needs its spare when an earlier command of its tenant
       failed and had not responded before the ADD was first presented (the
       spare refusal, see "Update ordering rules")
     - ``UpdStepSpareWrite``
   * - ``UpdErrFilterRegion``
     - FILTER_WRITE, or ADD or DELETE with ``filter_valid``, whose
       ``filter_bank`` is ``NB`` or above, whose ``filter_word`` lies in
       neither configuration bank's region for the command's family, or
       whose ``filter_word`` lies in a counting region of either family in
       either bank of another tenant
     - ``UpdStepCheck``
   * - ``UpdErrReadResp``
     - a read of the primary or the overflow bucket returned an error
     - ``UpdStepPrimaryRead`` or ``UpdStepOverflowRead``
   * - ``UpdErrWindow``
     - the primary's header links an overflow bucket outside the window
     - ``UpdStepOverflowRead``
   * - ``UpdErrFull``
     - ADD with no entry of its key, no free entry, and no spare or an
       overflow bucket already linked
     - ``UpdStepCheck``
   * - ``UpdErrNotFound``
     - DELETE with no valid entry of its key
     - ``UpdStepCheck``
   * - ``UpdErrWriteResp``
     - a write returned SLVERR or DECERR; the writes acknowledged before it
       stay, later writes and the filter word are skipped
     - the step of that write
   * - ``UpdErrDrainBusy``
     - EPOCH_SWITCH while the tenant's drain is busy
     - ``UpdStepSwitch``
   * - ``UpdErrConfig``
     - EPOCH_SWITCH that fails the configuration checks
     - ``UpdStepSwitch``

Writes
~~~~~~

The engine writes each bucket with one AXI4 burst: ``AWADDR`` is the
bucket's byte address, ``AWLEN`` is ``beats - 1``, ``AWSIZE`` the full bus
width, ``AWBURST`` INCR, ``AWCACHE`` 0011 and ``AWPROT`` 000. ``AWID`` is
the update context. WSTRB selects the bytes that change. In the small build
beat 0 carries bytes 0 to 31 and beat 1 bytes 32 to 63, and a beat may have
no strobe set. W beats follow the order of their AW transfers, and a
context has at most one write outstanding. BREADY is high after reset.

A command makes its writes one after the other, each after the response of
the one before:

.. list-table::
   :header-rows: 1

   * - outcome
     - writes, in order (step)
   * - ADD, next-hop change
     - the three next-hop bytes of the entry (``UpdStepEntryWrite``)
   * - ADD into a free entry
     - the whole entry with its valid bit still clear
       (``UpdStepEntryWrite``), then header byte 0 with the valid bit set
       (``UpdStepHeaderWrite``)
   * - ADD with the spare
     - the whole spare bucket (``UpdStepSpareWrite``), then header bytes 0
       to 4 of the primary with the overflow-valid bit and the pointer
       (``UpdStepHeaderWrite``)
   * - DELETE
     - header byte 0 of the entry's bucket with its valid bit clear
       (``UpdStepHeaderWrite``), then the entry's length byte as 255
       (``UpdStepLengthWrite``), then, when the entry was in the overflow
       bucket and none of its entries is left valid, header byte 0 of the
       primary with the overflow-valid bit clear (``UpdStepHeaderWrite``)

A new entry holds the command's prefix, length, tenant and next hop, with
the reserved bits zero. The spare bucket is written with a header that has
only entry 0 valid and no overflow link, the new entry in entry 0, every
other entry zero except its length byte, which is 255, and bytes 56 to 63
zero. Header bits that a write carries but does not change are written with
the values the engine read.

Filter writes and epoch switches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A filter word is written into word ``filter_word`` of Bloom bank
``filter_bank``. The write costs the lookup pipeline one admission slot and
nothing else. An EPOCH_SWITCH waits until every earlier command has
retired, so a switch follows the filter words that software sent ahead of
it. It then retires with the register file's answer, and the drain that
follows it holds no later command. Later commands of the same tenant write
their filter words, and later DELETEs of that tenant take their turn, only
after the switch has been answered.

Update ordering rules
~~~~~~~~~~~~~~~~~~~~~

Lookups never wait for updates, so a lookup can read a bucket while a
command writes it, and can test a filter word before or after a command
writes it. The engine orders its writes so that every result is still the
route from before or after each update. Precisely, a result is the longest
match in the table after some set of the commands that overlap the lookup,
where the set holds every command that responded before the lookup was
admitted, holds no command that had not started when the lookup was
decided, and holds every command of the lookup's tenant that is earlier
than any DELETE it holds. A lookup admitted after a DELETE's response
therefore never returns the deleted entry, unless a later command adds it
again.

Two routes nest when they are of one family and their prefixes agree on
the shorter of their lengths, so that one covers the other. A lookup's
result depends only on the routes that contain its key, and any two of
those nest. Two commands on routes that do not nest therefore commute for
every lookup, and a DELETE only has to keep its order with the earlier
commands of its tenant whose routes nest with its own. The result is
therefore still the table after a set as above, because the commands that
a DELETE overtook do not touch the routes of the lookup's key and can be
counted in the set or left out as it requires.

DELETEs of one tenant that are in flight together share a drain of the
tenant's lookups, and most of them may write in any order. Two DELETEs can
only both matter to one lookup when their routes nest, and then the order
has to be kept when the shorter route goes first. Take Y = 10.1.0.0/16 and X = 10.1.2.0/24 in the table, then
DELETE Y and DELETE X. A lookup of 10.1.2.3 reads both buckets in one round,
so if X went first, the lookup could find X gone and Y still there and
return Y, which is the table after neither order. The later DELETE X
therefore reads its bucket only after DELETE Y's last write response. In
the reverse order (DELETE X, then DELETE Y) a lookup that finds Y gone and
X still there returns X, the table before both, so the two may share a
flip.

Filter words and turns are ordered per tenant, while responses stay in
global command order. This rests on tenant isolation. A lookup of tenant
``t`` tests only ``t``'s filter regions and reads only buckets in ``t``'s
window, and a command of another tenant writes only words and buckets that
``t`` cannot read, which the isolation checks enforce. Such a command
cannot change a result of ``t``, so it may be counted in the set above or
left out.

A command whose tenant is ``T`` or above fails its check, joins no tenant's
order and is counted in no turn. It passes its filter step at once and only
takes its place among the responses.

The engine keeps these rules:

* A command reads and writes its primary bucket and the linked overflow
  bucket only while no earlier command in flight holds that primary.
* A DELETE also starts its reads only after the last write response of
  every earlier DELETE in flight of its tenant and family whose route is
  shorter and covers its own. The start stage makes this compare with both
  prefixes masked to the shorter length. The engine may make the same
  compare against every earlier command in flight of a nesting route, in
  either direction, because a wait for the others only delays the read.
* A new entry is written with its valid bit clear, and its valid bit is set
  only after that write's response. Only an entry that is free (valid bit
  clear, length 255) is taken.
* A spare is written whole before the primary's header links it. The write
  waits until every earlier command of its tenant has had its last write
  response, because a DELETE still in flight may be emptying the same
  bucket under another primary, and its header write would clear the new
  entry. Such a DELETE is always of the same tenant, since the spare lies
  in the tenant's window.
* The spare refusal. An ADD that needs its spare is refused with
  ``UpdErrSpare`` at step ``UpdStepSpareWrite``, and writes nothing, when
  an earlier command of its tenant failed (its response has any status
  other than ``UpdOk``, at any step) and had not responded before the
  first cycle in which the ADD was presented on ``s_update`` (TVALID high
  with the ADD's data). The cycles from there to the ADD's handshake do not
  matter, and a response whose handshake falls in that first cycle counts
  as not yet responded.

  The reason: a DELETE that failed, whether at its check, at a read or at
  a write, can leave the bucket it was to empty linked under its old
  primary, and a spare written whole and linked under a second primary
  would then sit in two chains. Software can only name its spares from the
  responses it has seen when it presents the ADD, and AXI4-Stream does not
  let it take a presented transfer back, so every failure it could not
  have seen by then counts. The engine cannot tell which bucket a failed
  command left linked, so any failure of the tenant counts, whatever its
  status, and a refused ADD is itself a failure for the ADDs presented
  before its response. A failure of another tenant, or one that responded
  before the ADD was presented, does not count, since software has seen it
  and names its spares after it. A command of tenant ``T`` or above
  belongs to no tenant and counts for none.
* A DELETE clears the valid bit, overwrites the length with 255 after that
  write's response, and unlinks an emptied overflow bucket after that.
* A command's filter word is written once its last write response is in
  and every earlier command of its tenant has passed this filter step. A
  command without a word, or that failed, passes the step without a word
  at the same point, and an EPOCH_SWITCH passes it once the switch has
  been answered. A lookup that sees a new filter bit therefore reads a
  bucket that already holds the entry.
* A command responds after its filter word, and responses leave in command
  order over all tenants.
* A DELETE that found its entry makes its first write only after its turn,
  a flip of its tenant at or after the turn, and the decision of every
  lookup of its tenant admitted before that flip. The turn is the first
  cycle in which every earlier FILTER_WRITE and EPOCH_SWITCH of its tenant,
  and every earlier ADD of its tenant and family whose route nests with its
  own, has passed its filter step, and admission has left an empty cycle
  after the last filter write. The flip comes in the first cycle at or
  after the turn in which the drain of the tenant's previous flip has
  ended, and every DELETE of the tenant that has its turn by then shares it
  and its drain.

The turn counts a nesting ADD until its filter step, also when its context
has been freed before the DELETE starts, since its word may still wait
behind slower commands of the tenant. Filter steps pass in command order
within a tenant, so an engine may wait instead for every earlier command of
the tenant up to the last of the commands above. It waits longer then, but
keeps the rule.

Each wait of a DELETE has its own reason:

.. list-table::
   :header-rows: 1

   * - wait
     - reason
   * - the filter step of an earlier ADD of its tenant whose route is
       longer and lies under its own
     - the ADD may replace the deleted route for some keys, and its entry
       must be findable through the filter before the shorter route goes
       (see the covering case of the example below)
   * - the filter step of an earlier ADD of its tenant whose route is
       shorter and covers its own
     - a lookup that tested the filters before the ADD's word was written
       has only the DELETE's length as a candidate of the two, and would
       find nothing once the DELETE has written (see the covered case of the
       example below)
   * - the filter steps of the earlier FILTER_WRITEs and EPOCH_SWITCHes of
       its tenant
     - software may set the bits of an earlier route with a FILTER_WRITE,
       and an EPOCH_SWITCH changes the bank that later lookups test, so
       neither may be overtaken
   * - the empty admission cycle after the last filter write
     - the Bloom unit writes a word only in a cycle without a lookup at its
       RAM stage, so a lookup admitted before that cycle may still test the
       old word
   * - the decision of the lookups admitted before its flip
     - they may have tested the filters before the words above were
       written
   * - the end of the previous drain before a flip
     - the fence counts the undecided lookups of a tenant in two
       generations, and a flip must take over an empty one
   * - an earlier command on the same primary bucket
     - the bucket lock, as for every command, because the DELETE writes
       header bytes from its own read of the bucket
   * - the last write response of an earlier DELETE of a shorter route that
       covers its own
     - a lookup reads the buckets of both routes in one round and could
       otherwise find the longer route gone and the shorter one still
       there (see the example above)
   * - the last write response of an earlier command of a nesting route
       other than the one above, where the engine makes it
     - none of its own. Two DELETEs of which the longer goes first can
       share a flip, because a lookup that finds the shorter route gone and
       the longer one still there returns the table before both. An earlier
       ADD of a nesting route is waited for through its filter step, which
       follows its last write response. The wait only comes from a masked
       compare that does not tell the directions or the kinds apart

A DELETE does not wait for earlier commands of its tenant whose routes do
not nest with its own, for a DELETE that found nothing, or for commands of
other tenants. Its filter word still follows those of the earlier commands
of its tenant, and its response every earlier response, as for any command.

Route replacements show which waits a DELETE keeps. Software adds the new
route and then deletes the old one, and in most replacements the two do
not nest:

* Y = 10.1.0.0/16 is replaced by Z = 10.2.0.0/16: ADD Z, then DELETE Y.
  Nothing nests, so the DELETE starts, has its turn and writes as soon as
  its own read is in and its drain is over, even while the ADD still waits
  for its read. A lookup of 10.1.2.3 depends only on Y and one of 10.2.3.4
  only on Z, so either order of the two is a table after some order.
* Y = 10.1.0.0/16 is in the table and a longer route X = 10.1.2.0/24 takes
  over part of it: ADD X, then DELETE Y, which covers X. The DELETE has its
  turn after the ADD's filter step, so the fence holds. A lookup of 10.1.2.3 that tested the
  filters before X's word was written has no /24 candidate. Without the
  fence it could probe /16 after the DELETE and return DEFAULT, which is
  neither Y nor X.
* X = 10.1.2.0/24 is in the table and a shorter route Y = 10.1.0.0/16
  takes its place: ADD Y, then DELETE X, which Y covers. The DELETE waits
  in the same way for the ADD's filter step. A lookup of 10.1.2.3 that
  tested the filters before Y's word was written has no /16 candidate, and
  once X is gone it would return DEFAULT, while the table holds X before
  the DELETE and Y after it.

Only DELETEs are fenced. After ADD X = 10.1.0.0/24 and then ADD Z =
10.1.0.0/20, a lookup that tested the filters before X's filter word was
written can return Z, the route after Z and before X. Fencing every write
would cost a memory round trip per command.

The per-tenant order of filter words, DELETE turns and spare writes rests
on tenant isolation. The two-tenant models below check it with lookups of
both tenants, and show that it breaks once two tenants share a filter word
or a bucket. The one-tenant pipeline model holds a command whose bucket
is locked at the start, while the engine starts it and lets it wait in its
update context until the earlier holders are freed. The two-tenant
pipeline model has that wait in the context, as the engine does.

The length write of a DELETE matters when the bucket is read in two halves.
Entries at byte 32 and above do not share their 32 bytes with the header.
A lookup may read the header after a later ADD set a valid bit and the
entry before the DELETE wrote it, and the length 255 makes that pair miss.
The same holds for the entries of a spare and of a new table, which is why
they carry length 255.

.. list-table:: Requests that meet on one bucket or filter word
   :header-rows: 1

   * - case
     - outcome
   * - two commands on one primary bucket
     - the later one starts its reads after the earlier one's last write
       response
   * - a lookup reads a bucket that a command writes
     - the lookup sees each 32-byte half before or after each write
   * - a lookup tests a filter word that a command writes
     - as for any filter write, the lookup sees the old or the new word
   * - a DELETE and a lookup of its tenant admitted before the flip that
       the DELETE shares
     - the lookup is decided before the DELETE writes
   * - two DELETEs of one tenant whose routes do not nest
     - both have their turn once the earlier FILTER_WRITEs and
       EPOCH_SWITCHes of the tenant, and the earlier ADDs of routes that
       nest with their own, have passed their filter step, share a flip and
       write after one drain
   * - two DELETEs of one tenant whose routes nest, the shorter one first
     - the longer one reads its bucket after the shorter one's last write
       response, and then has a flip of its own
   * - two DELETEs of one tenant whose routes nest, the longer one first
     - no order is needed, and they may share a flip
   * - an ADD and then a DELETE of one tenant whose routes do not nest
     - the DELETE does not wait for the ADD
   * - an ADD and then a DELETE of one tenant whose routes nest
     - the DELETE has its turn after the ADD's filter step
   * - an ADD's spare is the overflow bucket that an earlier DELETE empties
     - the spare write follows the DELETE's unlink write response. If the
       DELETE fails and had not responded before the ADD was first
       presented, the spare refusal above refuses the ADD
   * - commands of two tenants
     - each tenant's filter words and DELETE turns keep their own order;
       neither waits for the other except for the order of responses
   * - two commands in flight name the same spare
     - not allowed; software names a spare again only after the command
       that was given it has responded and did not use it

Model checking
~~~~~~~~~~~~~~

The rules were checked in Murphi (``make model``, outside CI) with four
models at the smallest size at which requests meet. Each model holds the
rules as stated above, and each wait is also removed on its own, in a run
that must find a counterexample. The runs, with what each checks, its
expected outcome, states and time, are listed in the test plan under
"Model runs".

A model knows only the routes of one lookup key, a long and a short one,
which nest, and routes that contain no key of the lookup and are taken to
nest with none of them. A route that nests with the short one without
containing the key (a longer route beside the key) is such a route, so the
models let a DELETE overtake commands that the engine keeps in order, which
only adds behaviour.

Two models have one tenant:

* ``dv/murphi/update_messages.m`` holds the engine, one lookup with two
  candidate lengths and a memory that writes and serves each 32-byte half
  at its own time, with reads and writes unordered. Seventeen command
  scripts cover the longer route replacing a shorter one (also behind a
  DELETE in another bucket), DELETE then ADD on one entry, ADD, DELETE and
  ADD on one entry, an overflow bucket linked by a spare, emptied and
  linked again, a spare that an earlier DELETE empties under another
  primary, an ADD into an entry never written, a DELETE whose length write
  fails, the nested DELETE pair in both orders, a shorter route replacing a
  longer one, a DELETE overtaking an ADD of a route that does not nest, an
  ADD whose filter bit a later FILTER_WRITE sets (the route counts as added
  by the FILTER_WRITE), a spare named after a DELETE of its last route
  that fails its header write, and spares named after a DELETE that fails
  its overflow read, one refused at its check and one that fails its
  length write while the port holds the spare ADD until the DELETE has
  responded. A spare ADD is presented and accepted in two steps, and the
  refusal takes its sample at the first. Every other command of a script
  is presented at its start. The
  model checks every result against the property above with the set closed
  over every earlier command of a held DELETE, which is stricter than the
  engine's order, the final buckets, and that every command retires and
  the lookup is decided from every state.
* ``dv/murphi/update_pipeline.m`` steps the engine cycle by cycle with two
  contexts, a retirement queue of three entries and the DELETE fence, in
  which every DELETE that has its turn flips at once when the previous
  drain has ended, under every script of commands on two buckets, any
  read and write latency, retirement stalls and lookups admitted and
  decided in any cycle. A command is an ADD, an ADD with a spare, a DELETE
  or a command without writes (FILTER_WRITE or EPOCH_SWITCH). A route of
  the key is the short one in bucket 0 and the long one in bucket 1. A
  DELETE is held at the start, like a locked command, while an earlier
  DELETE of a covering route is in a context, with the same compare
  against the command started in that cycle. The model checks one context
  per bucket, the spare wait, filter words after every earlier write
  response, that a DELETE reads after the last write response of an
  earlier covering DELETE, that it writes after the filter steps of the
  earlier commands without writes and ADDs of nesting routes and after the
  decision of every lookup admitted before its flip, and progress. It runs
  four commands whose routes are all of the key, and three commands whose
  routes are free, to stay within the limit of 300 seconds per run.

These two write a command's filter word when it responds, as the engine
did before filter words were ordered per tenant. With one tenant the only
difference is how long a response can lag its word.

The other two have two tenants. Each tenant owns its buckets, filter words,
DELETE turns, fence and one lookup, and the per-tenant waits are modelled
as stated above:

* ``dv/murphi/update_tenants.m`` is the message model with six buckets
  (a long primary, a short primary and a spare per tenant) and four
  commands, in which the filter step comes apart from the response. In six
  scripts the tenants interleave. Tenant B adds a long route, tenant A
  adds a long route and deletes its short one, then B deletes its short
  one. Each tenant deletes the last route of its overflow bucket, then
  each reuses that bucket as the spare of its short primary. Tenant A adds,
  deletes and adds again one key on one filter word while an ADD of B is in
  flight. Tenant A deletes its short route and then the longer one above
  it, around a replacement of B, so A's second DELETE waits for the first.
  Tenant A replaces its long route by the short one while B replaces its
  short route by the long one. Tenant A adds a route that nests with none
  of its key and deletes its short route without waiting for it, around a
  replacement of B. The model checks every result of either lookup against
  the property above, that no command writes and no lookup reads a bucket
  of the other tenant, each command's status, the final buckets, that
  every route left in a tenant's table has its filter bit (no false
  negative), and that an ADD sets its filter bit only once its entry is in
  the bucket. Every rule except the one of the finished state moves the
  state forward, so the check that no state is stuck also shows that every
  command retires and both lookups are decided. Rumur's liveness check did
  not finish within the run limit at this size, and the scripts are run one
  at a time.
* ``dv/murphi/update_tenants_pipeline.m`` steps the engine cycle by cycle
  like the one-tenant pipeline model, with the per-tenant filter pick
  ahead of the responses, the registered order compares, the turn targets
  of the DELETEs, the filter register and its landed flag, and per tenant
  a fence over two generations of lookup counts, flipped once for every
  DELETE of the tenant that has its turn. A command whose bucket is locked,
  or a DELETE behind an earlier DELETE of its tenant whose route covers
  its own, starts and waits in its context for the contexts that the
  registered compare named, less those freed since. Commands on one
  bucket share a route, and a tenant's two buckets hold either two routes
  that nest, the short one in the first bucket, or two that do not, in
  separate runs. A DELETE's turn target is one more than the rank of the
  last earlier command of its tenant that its turn needs, and its turn
  comes once the tenant's count of filter steps reaches it. The target is
  taken from the script, as if the engine knew the route of every earlier
  command not yet past its filter step. The model runs every
  script of three commands of any kind in which both tenants have a
  command, with both lookups admitted and decided in any cycle and the
  filter banks taking the word in any cycle. It checks one context per
  bucket, that each tenant's filter steps follow its command order and
  each command's last write response, that a response follows its filter
  step, that a spare's first write follows the last write response of
  every earlier command of its tenant, that a DELETE reads after the last
  write response of an earlier covering DELETE of its tenant, that its turn
  follows the landed words of the earlier commands of its tenant that it
  needs, that its first write follows the decision of every lookup
  of its tenant admitted before its flip, that a busy fence belongs to
  flipped DELETEs of its tenant, and progress. The scripts are run in
  nine parts: by the order of the tenants (AAB, ABA and ABB), and by
  whether the tenant with two commands has them on one bucket, on two
  buckets with nesting routes or on two buckets with routes that do not
  nest.

Three rules as first written were wrong, and the models gave a
counterexample for each. A spare written with its unused entries zero lets
a torn read return an entry of tenant 0, length 0 and next hop 0. Taking
any entry with a clear valid bit lets a torn read return a deleted route
after a failed length write, or the zero entry of a new table. Overlapping
DELETEs of one tenant were first left in any order. In the nested pair of
the ninth script the lookup's read of the short bucket was served before
DELETE Y's write and its read of the long bucket after DELETE X's, and it
returned Y. Write order alone cannot prevent that, because a lookup reads
its candidates in one round, so the later DELETE of a nested pair waits for
the earlier one's last write response before it reads.

When the turn was narrowed to nesting routes, the models showed two more
things. The turn must count a nesting ADD until its filter step, and not
only while the ADD holds a context. In the eighth script DELETE O3 (another
route) reads slowly, ADD X writes its entry and frees its context, and
DELETE Y starts after that. Counting only live contexts, Y has its turn at
once and clears its entry, and a lookup admitted then tests the filters
before X's word, finds no long candidate and the short one gone, and
returns DEFAULT. The start wait, on the other hand, is needed only for an
earlier DELETE of a covering route. The message model passes with the
engine's compare also holding a DELETE for an earlier DELETE of a longer
route and for an earlier ADD of a nesting route, and without them.

Three choices were left open, and the models showed which one holds:

* A command takes its retirement queue entry when it starts. Taken when
  the context is freed, the queue can fill with younger commands while the
  oldest still holds its context, and nothing retires.
* A bucket compare that is registered for timing also compares with the
  command started in the cycle of the compare. The covering compare of a
  DELETE does the same.
* The fence snapshot at a flip holds the lookups admitted in earlier
  cycles and not decided, a decision in the snapshot cycle clears its
  lookup, and after the snapshot lookups only leave it.

The two-tenant message model must also fail when a filter word or a spare
is shared between the tenants, and when the turn, the fence, the spare wait
or the filter step covers the other tenant's earlier commands or lookups
instead of its own. For example, take B ADD X, A ADD X, A DELETE Y and B
DELETE Y with the long bits of both tenants in one word and the short bits
in another. B's DELETE writes A's short bit as clear, because software had
seen A's DELETE by then. That word can land before A's ADD has written its
long bit, and a lookup of A then tests neither length and returns DEFAULT.
The two-tenant pipeline model must fail when the turn or the filter pick
ignores the tenant's order, when a DELETE takes its turn without the empty
admission cycle after the last filter write, when a fence waits for the
other tenant's lookups, when a flip does not wait for the end of the
tenant's previous drain, and when the lock or covering compare misses the
command started in its cycle.

``make model`` also checks a variant that the engine does not use, in
which filter words leave in command order ahead of the responses and a
DELETE writes its own word before its bucket writes. It keeps the
property and fails without the fence. It would also take a DELETE's bucket
writes out of the wait of a later DELETE behind an ADD, at the cost of a
word that is written for a DELETE that may still fail.

The message models take admission and the filter test as one step, which
the turn's empty admission cycle makes exact. The models leave out the
epoch switch, read errors other than the one-tenant message model's,
overflow pointers outside the window, more than
two tenants, IPv4 buckets (entries 2 and 3 behave like IPv6 entry 1),
overflow reads in the pipeline models, and engine reads torn in halves (no
other command writes a bucket the engine reads). A DELETE's wait for an
earlier EPOCH_SWITCH is checked only through the commands without writes
of the pipeline models, and for an earlier FILTER_WRITE also in the
thirteenth script of the one-tenant message model. A turn that counts a
nesting ADD only while it holds a context is checked in the one-tenant
models, since the two-tenant pipeline model takes the turn targets from
the script. The two-tenant message model also leaves out write errors,
the spare refusal, the unwritten entries of a new table and spares, and
more than one lookup of a tenant at a time. The two-tenant
pipeline model has three commands where the one-tenant model has four, to
keep each run within the limit of 300 seconds, and it marks a command done
in the cycle of its last write response, a cycle earlier than the engine.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two lookups read one bucket
     - both reads are made, in either order at the memory
   * - a lookup and an update command on one bucket or filter word
     - as in the table of Update ordering rules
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
     - round robin among the ready tenants, with marked tenants ahead of
       it (see Result credits)
   * - an ``EPOCH_SWITCH`` and an APB write to the same tenant
     - when the switch would be decided in the write's first access cycle,
       it waits one cycle, so the write takes effect first and the switch's
       checks see it. A write whose first access cycle comes after the flip
       sees the new ``ACTIVE_BANK`` and a busy drain, so a write to either
       bank returns PSLVERR until the drain ends
   * - a ``STAT_CLEAR`` write and an event of the same tenant's counter
     - an event that reaches the counter in the clear's first access cycle
       is counted after the clear, so the counter holds 1 (2 for
       ``FP_READS``). Earlier events are cleared

Performance targets
-------------------

The targets hold with 16 tenants backlogged (each with requests waiting,
credits to spare and a guarantee in proportion to its weight) and a memory
whose read latency is uniform between 200 and 400 cycles, with one R beat a
cycle. The memory bound of a set of lookups is one lookup per
``beats_per_bucket`` x (mean reads per lookup) cycles, but never more than
one per ``beats_per_bucket`` cycles. The backlogged tenants reach at least
90% of the memory bound of their own lookups.

A lookup of a tenant under its share that needs no overflow read and at
most eight needed reads finishes within its memory latency plus 24 cycles,
from the request handshake to result TVALID. The needed reads are the
primary reads of every candidate up to the one that decides the lookup. The
memory latency of a read is the latency that the memory draws for it, from
the AR handshake to the first cycle in which its first beat may be returned,
plus one cycle for each further beat. A lookup's memory latency is the sum,
over its rounds, of the memory latency of the needed read of that round
that would end last. Every other cycle is the block's, including the cycles
in which a needed read waits for the R channel behind other reads. The
block must not lengthen that wait for everybody, so its grant budget keeps
the reads granted within 256 beats (``ARLEN`` + 1 each) plus one burst in
any 256 cycles. Up to four reads granted while ARREADY was low can then
leave back to back, so the ARs themselves ask for at most 256 beats plus
five bursts in any 256 cycles. The latency target holds while the other
tenants reach 90% of their memory bound.

For example, in the large build a lookup accepted in cycle 1,000 has one
needed read, whose AR is taken in cycle 1,010 and whose beat the memory may
return from cycle 1,310. Its memory latency is 300 cycles, so its result
must be valid by cycle 1,324. If the beat is taken in cycle 1,310 the result
is valid in cycle 1,317, and if the beat waits for the R channel until
cycle 1,318 the lookup misses the target by one cycle.

The block's fixed path is 10 cycles from the request handshake to ARVALID of
the lookup's first read and 7 cycles from the last R beat of a needed read
to result TVALID. The AR channel takes one address a cycle, so the last of
``n`` reads of a round goes out at least ``n - 1`` cycles after the first,
and a lookup of one round spends at least ``16 + n`` cycles in the block.
In the small build, whose reads take two beats, a lookup whose reads all
have the same latency and return in order spends ``15 + 2n``, so there
lookups of five or more needed reads miss the target.
Lookups of more than eight needed reads are therefore a known miss of the
target. For example, a key that is a candidate at all 16 lengths of a
family and misses at each spends at least 32 cycles in the block when its
budget covers every candidate.

With one update command for every 64 lookups accepted, the lookup rate
divided by the memory bound of the same lookups falls by at most the update
engine's share of the read arbitration against the same ratio without
updates. The share is ``UPDATE_WEIGHT`` / (``UPDATE_WEIGHT`` + sum of the
tenant weights), which is 1/17 with 16 tenants of weight 1. The bound is taken from the lookups of
the same period because their read counts depend on the tables, which the
commands change. The target holds for steady tables, in which every route
added is deleted again and every ADD and DELETE carries the filter word of
software's counting filter. The engine must answer the commands at the rate
at which they are offered.
