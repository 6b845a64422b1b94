====================================
Bellwort-AUE interface specification
====================================

Bellwort-AUE takes order-entry records on a 64-bit AXI4-Stream, keeps a call-auction
book for each of its instruments, and at each instrument's end of call finds the
equilibrium price and allocates fills. Everything it reports leaves on a 128-bit
AXI4-Stream as 32-byte messages. Configuration, commands and counters sit behind an
APB4 slave. This document states what you see at those ports, completely enough to
build a reference model and a testbench from it without reading the RTL.

All multi-byte fields are little-endian. Byte ``b`` of a record or message travels
in bits ``8*(b mod W)+7 : 8*(b mod W)`` of beat ``b div W``, where ``W`` is the bus
width in bytes (8 on ingress, 16 on egress).

Sizes
=====

Every size is a parameter of ``bw_top``. The full size is the product, and the
layout size is used for place and route.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Full size
     - Layout size
   * - ``NUM_INSTRUMENTS``
     - instruments
     - 128
     - 16
   * - ``NUM_ORDERS``
     - resting orders (order handles)
     - 32,768
     - 2,048
   * - ``NUM_LEVELS``
     - live price levels
     - 8,192
     - 1,024
   * - ``OID_BUCKETS``
     - buckets per order-ID table (two tables, four ways)
     - 8,192
     - 512
   * - ``LVL_BUCKETS``
     - buckets per level table (two tables, four ways)
     - 4,096
     - 512
   * - ``HOLD_DEPTH``
     - hold queue records
     - 256
     - 256

There are always 16 sessions, 8 stash entries in each hash table, four tick tiers
per instrument and a band of 2,048 ticks per instrument and side.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``time_of_day``
     - in
     - 64
     - Nanoseconds, non-decreasing while out of reset
   * - ``s_axis_tdata``
     - in
     - 64
     - Ingress data
   * - ``s_axis_tkeep``
     - in
     - 8
     - Ingress byte enables, must be all ones
   * - ``s_axis_tvalid``
     - in
     - 1
     - Ingress valid
   * - ``s_axis_tready``
     - out
     - 1
     - Ingress ready
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s_axis_tuser``
     - in
     - 1
     - MAC-level error on this beat
   * - ``m_axis_tdata``
     - out
     - 128
     - Egress data
   * - ``m_axis_tkeep``
     - out
     - 16
     - Always all ones
   * - ``m_axis_tvalid``
     - out
     - 1
     - Egress valid
   * - ``m_axis_tready``
     - in
     - 1
     - Egress ready
   * - ``m_axis_tlast``
     - out
     - 1
     - Second beat of a message
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 12
     - APB byte address, word aligned
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``s_apb_pready``
     - out
     - 1
     - APB ready
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB error
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

Both streams follow AXI4-Stream: a beat moves in a cycle in which valid and ready
are both high, and valid, once raised, stays high with stable data until the beat
moves. The block may lower ``s_axis_tready`` at any time, including inside a frame.

APB timing
----------

The APB slave drives ``s_apb_pready``, ``s_apb_prdata`` and ``s_apb_pslverr``
from registers, so no input but ``rst_n`` reaches them in the same cycle. The block
decides a transfer in the cycle of its setup phase. It decodes the address, reads
the register and settles whether the transfer answers ``pslverr``, and it presents
that response in the access phase. A ``CMD`` write is decided later, in its last
wait state.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Wait states
     - Decided in
   * - Read of any address
     - 0
     - setup phase
   * - Write to any address but ``CMD``
     - 0
     - setup phase
   * - ``CMD`` write with command ``CONFIGURE``
     - 1 to 32, while the staged settings are checked
     - last wait state
   * - Any other ``CMD`` write
     - 1
     - the wait state

``s_apb_pready`` is high in exactly one cycle of each transfer, the cycle that
completes it, and low in every other cycle. ``s_apb_pslverr`` is high only in that
cycle of a transfer that answers an error. ``s_apb_prdata`` holds the read value in
that cycle of a read and is 0 in every other cycle in which ``rst_n`` is high,
including the completing cycle of a write. ``psel`` can stay high from one transfer to the next, and a setup phase
in the cycle after a completing cycle is served like any other, so back-to-back
reads and writes take two cycles each.

A read returns the value the register holds in the cycle of its setup phase. A
change in a later cycle of the transfer, such as a counter that counts in the
access phase, is returned by the next read. A write takes effect at the clock edge
that completes it, so a read whose setup phase follows in the next cycle returns
the new value. What a transfer has decided stands until it completes. Only an APB
transfer can issue a command, so between decision and completion a command can
finish but none can start, and a write refused because a command was in flight is
still refused when that command finishes in the meantime.

The outputs below are not driven straight from a register. Every other output is.

.. list-table::
   :header-rows: 1

   * - Output
     - Driven by
     - Reason
   * - ``s_axis_tready``
     - An AND of ``rst_n``, the ingress ready register and the registers that
       mark initialization done in the four table units
     - It is low in every cycle in which ``rst_n`` is low, so that no beat is
       accepted at a clock edge that resets the block
   * - ``s_apb_pready``
     - An AND of ``rst_n`` and the response register
     - It is low in every cycle in which ``rst_n`` is low, so that no transfer
       completes at a clock edge that resets the block
   * - ``m_axis_tvalid``
     - An AND of ``rst_n`` and the egress valid register
     - It is low in every cycle in which ``rst_n`` is low, so that no beat moves
       at a clock edge that resets the block
   * - ``m_axis_tkeep``
     - a constant, all ones
     - Every message fills both beats

Ingress records
===============

A record is one frame of exactly 8 beats (64 bytes) with ``tlast`` on the eighth.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - kind
     - 1 add, 2 cancel, 3 modify, 4 resync
   * - 1
     - session
     - 0 to 15
   * - 2
     - side
     - 0 buy, 1 sell
   * - 3
     - order type
     - 0 limit, 1 market
   * - 4-5
     - instrument
     - 0 to ``NUM_INSTRUMENTS`` - 1
   * - 6
     - order class
     - add and modify: 0 regular, 1 closing-only (CO), 2 imbalance-only (IO);
       cancel and resync: reserved, zero
   * - 7
     - reserved
     - zero
   * - 8-11
     - sequence number
     - per-session, unsigned
   * - 12-15
     - reserved
     - zero
   * - 16-23
     - client order ID
     - any 64-bit value
   * - 24-31
     - price
     - signed, eight decimals (1.00 is 100,000,000)
   * - 32-35
     - quantity
     - unsigned
   * - 36-39
     - displayed quantity
     - unsigned, 0 means fully displayed
   * - 40-59
     - reserved
     - zero
   * - 60-63
     - CRC-32
     - over bytes 0 to 59

The CRC is the IEEE 802.3 CRC-32 as used by zlib: polynomial 0x04C11DB7, reflected
input and output, initial value 0xFFFFFFFF and final XOR 0xFFFFFFFF, computed over
bytes 0 to 59 in order and stored little-endian in bytes 60 to 63.

As an example, an add on session 3 with sequence number 42 for instrument 5, client
order ID 0x1122334455667788, a buy limit at 100.25 for 100 has bytes 0 to 59

::

   01 03 00 00 05 00 00 00  2a 00 00 00 00 00 00 00
   88 77 66 55 44 33 22 11  40 5c 89 55 02 00 00 00
   64 00 00 00 00 00 00 00  00 ... 00

and a CRC of 0x12258B06, sent as ``06 8b 25 12``. The first beat's ``tdata`` is
0x0000000500000301.

A cancel uses kind, session, sequence number, instrument and client order ID, and
ignores side, order type, price and the quantities. A modify uses every field of an
add: it names a live order by session and client order ID and carries the order's
side, type and class, its new limit price (ignored for a market order), its new
quantity and its new displayed quantity. A resync uses kind, session and sequence
number only. Reserved bytes must be zero in every kind.

Validation and reject reasons
=============================

Every frame yields exactly one message: an acknowledgement or a reject. When several
reasons apply, the first in check order is reported. The checks run in code order,
except that the order class checks (codes 23 to 25) run after code 16 and before
code 17, and a record that fails one is not checked further. The check order is
therefore 1 to 16, 23 to 25, then 17 to 22.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 1
     - ``MAC_ERROR``
     - ``tuser`` was high on any beat of the frame
   * - 2
     - ``FRAME_LENGTH``
     - ``tlast`` before the eighth beat, no ``tlast`` on the eighth beat, or a beat
       with ``tkeep`` not all ones
   * - 3
     - ``CRC``
     - CRC-32 mismatch
   * - 4
     - ``SESSION_RANGE``
     - session byte above 15
   * - 5
     - ``KIND``
     - kind not 1 to 4
   * - 6
     - ``QUARANTINED``
     - the session is quarantined and the record is not a resync
   * - 7
     - ``SEQ_GAP``
     - sequence number above the expected one; the session is quarantined
   * - 8
     - ``SEQ_REPLAY``
     - sequence number below the expected one
   * - 9
     - ``FIELD``
     - a reserved byte is non-zero, or an add or modify has side or order type
       above 1, an order class above 2, or order class 2 (IO) with order type 1
       (market)
   * - 10
     - ``INSTR_RANGE``
     - instrument not below ``NUM_INSTRUMENTS``
   * - 11
     - ``QUANTITY``
     - add or modify with quantity 0, quantity above ``MAX_QUANTITY``, or displayed
       quantity above quantity
   * - 12
     - ``PRICE_RANGE``
     - limit price negative, below tier 0's lower bound, not below the maximum
       price, or 2^40 or more above its tier's lower bound
   * - 13
     - ``OFF_TICK``
     - limit price not on a tick of its tier
   * - 14
     - ``LOT_SIZE``
     - quantity, or a non-zero displayed quantity, not a multiple of the lot size
   * - 15
     - ``INSTR_STATE``
     - the instrument is closed, closing or handed off
   * - 16
     - ``HOLD_FULL``
     - the record had to be held and the hold queue was full
   * - 17
     - ``MODIFY_CHANGE``
     - modify of an order live under the record's instrument whose side, order
       type or order class differs from the order's own
   * - 18
     - ``DUPLICATE_ID``
     - add whose (session, client order ID) is live
   * - 19
     - ``UNKNOWN_ID``
     - cancel or modify whose (session, client order ID) is not live, or is live
       under another instrument
   * - 20
     - ``STORE_FULL``
     - add with every order handle in use
   * - 21
     - ``ID_TABLE_FULL``
     - add whose key finds both buckets full and the stash full
   * - 22
     - ``LEVEL_TABLE_FULL``
     - add or modify that needs a new level, and either the level is the first of
       its price level while ``NUM_LEVELS`` price levels are live, or both buckets
       and the stash are full
   * - 23
     - ``CO_AUCTION``
     - add or modify of class CO while the instrument's auction is not a closing
       auction
   * - 24
     - ``IO_AUCTION``
     - add or modify of class IO while the instrument's auction is a volatility
       auction
   * - 25
     - ``IO_PLACE``
     - add or modify of class IO whose limit price is through the band or outside
       it

Codes 1 to 4 are framing faults. Codes 12 and 13 are checked only for limit adds and
modifies, and code 14 for every add and modify. A market order's price is ignored. An
instrument that has not been configured since reset has no tier and a maximum price
of 0, so every limit price fails code 12, and code 14 is not checked for it.
Codes 17 to 22 are decided by the book before any change, so a rejected record
leaves the book bit-identical. For a modify that leaves its level, the level it
leaves still counts as live and its entry as used when code 22 is decided. Codes 23
to 25 are decided with the phase check (see Auction kinds and auction-only orders),
so a record refused for its class never reaches the book.

A reject goes to the channel of the session named in byte 1 when that byte is below
16, even for a framing fault, and otherwise to the market-data channel. A frame too
short to hold byte 1 (first beat with ``tkeep[1]`` low) is rejected on the
market-data channel.

Sessions
========

Each session expects a sequence number, which is 1 after reset. A record that passes
codes 1 to 5 is handled by its session as follows.

* A resync is accepted whatever the session's state. It sets the expected number to
  its own number plus one, clears quarantine, and is acknowledged.
* Any other record on a quarantined session is rejected with ``QUARANTINED``.
* A number above the expected one is rejected with ``SEQ_GAP`` and quarantines the
  session.
* A number below the expected one is rejected with ``SEQ_REPLAY``.
* A number equal to the expected one consumes it: the expected number advances by
  one, whatever later checks decide.

Rejects with codes 1 to 8 consume no sequence number. Every record that reaches code
9 has consumed its number, so a resync that then fails code 9 has still resynchronized
its session. Above and below are plain unsigned comparisons, and the expected number
wraps from 0xFFFFFFFF to 0.

Time stamps and auction membership
==================================

Each record is stamped with ``time_of_day`` in the cycle in which its last beat is
accepted. A record belongs to its instrument's current auction exactly when its stamp
is below the instrument's end time. The end compares sample ``time_of_day`` one
cycle late, so the end fires at the earliest in the cycle after the first cycle in
which ``time_of_day`` has reached the end, once every record stamped below it has
passed the phase check, or earlier, when a record of that instrument stamped at or
after the end reaches the phase check.

Ends are taken in the order in which they fired, and ends that fire in the same
cycle in ascending instrument order. While an earlier uncross is being started, the
ends that fire wait, and the ends of up to eight firing cycles are kept apart. An
end that fires while the ends of eight cycles wait joins the latest of them and is
taken in instrument order among its ends, so its uncross can start ahead of one
whose end fired a few cycles earlier.

Random end
----------

An instrument configured with a non-zero ``RANDOM_WINDOW`` does not uncross at its
scheduled end. When the scheduled end fires (by the rule above), the block draws a
new end

``end = scheduled end + ((LFSR * RANDOM_WINDOW) >> 32)``

from the instrument's 32-bit LFSR, where the product is taken at full width, so the
drawn end lies in ``[scheduled end, scheduled end + RANDOM_WINDOW)``. The LFSR then
advances by one step. The drawn end replaces the instrument's end, a state message
with the current phase, the extension count and the drawn end is published, and the
drawn end fires as any end does. Records stamped below the drawn end belong to the
auction, including records stamped between the two ends. The draw message follows
the messages of every record of the instrument stamped below the scheduled end and
precedes those of records stamped at or after it that reach the phase check. A reject
decided before the phase check (codes 1 to 14) may come before it.

One draw is made for each scheduled end, also when many instruments reach theirs in
one cycle. The end of an extension is not drawn: it is the end that fired plus
``EXT_DURATION``. A draw with an offset of 0 fires at once.

A draw takes a few cycles. A record or command of the instrument that reaches the
phase check while its draw is under way waits for the draw's state message. It is not
held, so it is never rejected with ``HOLD_FULL`` for the draw.

The LFSR is a Galois register that shifts right: one step computes
``next = (LFSR >> 1) ^ (LFSR[0] ? 0x80200003 : 0)``, the polynomial
x^32 + x^22 + x^2 + x + 1. Every instrument's LFSR is 1 after reset.
``CONFIGURE`` loads it from ``RANDOM_SEED``, or with 1 when ``RANDOM_SEED`` is zero,
and it is otherwise changed only by draws, so it carries over from one auction to the
next.

Instrument phases
=================

.. list-table::
   :header-rows: 1

   * - Code
     - Phase
     - Records
   * - 0
     - closed
     - rejected with ``INSTR_STATE``
   * - 1
     - call
     - added to and cancelled from the book
   * - 2
     - uncross
     - held
   * - 3
     - extension
     - as in call
   * - 4
     - handed off
     - rejected with ``INSTR_STATE``
   * - 5
     - closing
     - rejected with ``INSTR_STATE``

Every instrument is closed after reset. You change phases with three commands, each
written to the ``CMD`` register:

* ``CONFIGURE`` copies the staged tiers, lot size, maximum price, collar and
  extension settings into the instrument's tables. It is accepted only while the
  instrument is closed.
* ``OPEN`` starts a call that ends at the staged ``END`` time. From closed it needs a
  configuration, takes the staged reference price, which must be in range and on
  tick, and places the band around it. From handed off
  it reopens the call with the band, collar and reference unchanged and an empty
  book (the residual book left with the export).
* ``CLOSE`` from call, extension or handed off moves the instrument to closing,
  cancels every resting order with one purge message each, frees its levels, bits,
  queues and order-ID entries, and then moves it to closed. The purge runs as one
  book operation per order, interleaved with other instruments' records, so they keep
  flowing while a large book is purged.

The extension count keeps its value through hand-off, closing and closed, in
``PHASE`` and in the state messages, and every ``OPEN`` that succeeds restarts it at
zero.

Commands travel the record path behind the records that arrived before them, so a
record ahead of a command is handled under the old setting and one behind it under
the new one. A command for an instrument that is uncrossing or has held records waits
in its hold list, in a slot of its own that never counts towards the queue's
capacity, and runs when the list is replayed. Each instrument has at most one command
in flight, and the ``CMD`` write of a second answers ``pslverr``.

Each change to call, extension, handed off, closing and closed is announced by a
state message on the market-data channel. The uncross phase is announced by the
auction result or extension notice that ends it.

Commands that meet an end
-------------------------

A command is applied when it reaches the phase check, and an end fires by time, so a
command written close to its instrument's end may be applied before the uncross or
after it. A command whose ``CMD`` write completes when ``time_of_day`` is at least
1,000 ns before the end (and no other record or command between ingress and the phase check) is applied
before the end fires. One whose write completes after the instrument's uncross has
started waits in the hold list and is applied when the list is replayed. Between the
two the order is free, and the outcomes are:

.. list-table::
   :header-rows: 1

   * - Command
     - Applied before the end
     - Applied after the uncross
   * - ``CLOSE``
     - closing, purge and closed; no uncross takes place
     - the uncross runs and its residual book is exported, then closing and closed
       (with no purge messages after a trade, no cross or no trade); after an
       extension notice the close purges the book
   * - ``OPEN``
     - bad state
     - reopens the call when the uncross handed the instrument off, bad state after
       an extension notice
   * - ``CONFIGURE``
     - bad state
     - bad state

A random-end draw is not an end for this rule: a command that reaches the phase check
between the scheduled end and the drawn end is applied in the call phase.

The band and the price grid
===========================

Each instrument has up to four tiers. Tier ``t`` covers prices from its lower bound
``LOWER[t]`` up to the next tier's lower bound (the last tier up to ``MAX_PRICE``),
with tick size ``TICK_SIZE[t]`` and global tick index ``BASE_TICK[t]`` at its lower
bound. The global tick of an on-tick price ``p`` in tier ``t`` is
``BASE_TICK[t] + (p - LOWER[t]) / TICK_SIZE[t]``. You set ``BASE_TICK`` so that the
index is continuous across tiers; the block does not check it.

When a call opens from closed, the band is placed so that the reference price has
band index 1,024: band index ``i`` is global tick ``G(reference) - 1024 + i`` for
``i`` from 0 to 2,047. The band stays until the instrument closes. A limit price
whose band index is in range is in band. Otherwise the order is:

* through the band, if it is a buy above the band or a sell below it. It executes
  at every in-band price, and for this auction it ranks ahead of every in-band
  order of its side.
* outside the band, if it is a buy below the band or a sell above it. It can never
  execute in this auction, is skipped by the scan and the allocation, and can be
  cancelled.

Market orders execute at every price and rank first on their side.

Through orders of one side rank among themselves in arrival order. Their rank never
decides a fill, because an auction that trades fills every through order of both
sides completely (see the equilibrium beyond the band, below).

Book rules
==========

An accepted add rests in the book and is acknowledged. Orders of one level, and of
each instrument's market, through and outside queues, keep arrival order. A cancel
removes the order wherever it rests and is acknowledged with the quantity it removed.

Modify
------

A modify changes a live order's limit price, quantity and displayed quantity. It
cannot change the order's side, type or class (code 17). The record's price is placed
as for an add, so a modify can move a limit order between any two places: from one
in-band level to another, or into or out of the through and outside queues. Levels
are created and removed, and bitmap bits set and cleared, exactly as an add and a
cancel would. A modify that needs a new level places it in the level table before it
removes the level it leaves, so the new level never takes the old one's entry.

* A modify that keeps the limit price (any price, for a market order) and lowers the
  quantity keeps the order's place in its queue.
* A modify that keeps the limit price and the quantity, and changes only the
  displayed quantity or nothing, also keeps the order's place.
* Any other modify (a new limit price, or a higher quantity) removes the order from
  its queue and appends it at the tail of the queue of its new place, so it loses its
  time priority.

Level aggregates and side totals follow the new quantity. An accepted modify is
acknowledged with the new quantity, and bit 0 of byte 28 of the acknowledgement is
set when the order kept its place. A modify to quantity 0 is rejected with code 11;
it is not a cancel. A rejected modify leaves the order where it was, unchanged.

Icebergs
--------

An order whose displayed quantity is non-zero and below its quantity is an iceberg.
A displayed quantity of 0, or equal to the quantity, means the order is fully
displayed. The displayed quantity must not exceed the quantity (code 11) and, when
non-zero, must be a multiple of the lot size (code 14). An iceberg takes part in the
auction, and is allocated, at its full remaining quantity in its queue position. When
an iceberg is filled partially, its displayed quantity becomes the smaller of its
displayed quantity and its remaining quantity. The residual export carries both
quantities.

Book version
------------

Each instrument counts the committed operations that change its book: accepted adds,
cancels and modifies, fills, purge cancels and residual exports (an iceberg's two
messages count once). The count is 0 after
reset, rises by one with each such operation, wraps at 2^32, and is never cleared
otherwise. Indicative messages carry its low 16 bits as it stood when their scan
started.

The order-ID table
------------------

Live orders are keyed by (session, client order ID). The table has two tables of
``OID_BUCKETS`` buckets of four ways and an 8-entry stash. The key's bytes are the
session byte followed by the 8 bytes of the client order ID, 9 bytes in all. Table 0's
bucket is the low bits of the zlib CRC-32 of those bytes, and table 1's bucket the low
bits of the CRC-32C (Castagnoli, polynomial 0x1EDC6F41, reflected, initial value and
final XOR 0xFFFFFFFF) of the same bytes.

An insert takes the lowest free way of its table 0 bucket, else the lowest free way of
its table 1 bucket. When both are full and a stash entry is free, it displaces: the
new key takes way ``v`` of its table 0 bucket, where ``v`` is bits
``log2(OID_BUCKETS)+1 : log2(OID_BUCKETS)`` of its table 0 CRC. The evicted key moves to
its bucket in the other table, taking the lowest free way, or, when that bucket is
full, evicting the way given by the two CRC bits above the bucket bits of that table's
CRC for the moving key. A chain evicts at most 8 keys. The key evicted eighth also
takes the lowest free way of its bucket in the other table, and goes to the lowest
free stash entry only when that bucket is full. When both buckets and the stash are
full the add is rejected with ``ID_TABLE_FULL`` and nothing changes. Stash entries
stay in the stash until deleted.

The level table
---------------

Levels are keyed by (instrument, side, band index, level class), where the level
class is regular or IO (see Auction kinds and auction-only orders). The bucket comes
from the instrument byte followed by the band index as two bytes, 3 bytes in all,
hashed as for the order-ID table into two tables of ``LVL_BUCKETS`` buckets of four
ways, so every level of one price, buy and sell, regular and IO, shares a pair of
buckets. A new level takes the lowest free way of the emptier of its two buckets
(table 0 when they are equal), else the lowest free entry of an 8-entry stash. Levels
never move.

A price level is an (instrument, side, band index) with a level of either class.
``NUM_LEVELS`` and ``LEVELS_LIVE`` count price levels, so an IO level beside a
regular level of the same price does not count again. An add or modify that needs a
new level is rejected with ``LEVEL_TABLE_FULL`` when the new level would be the first
of its price level and ``NUM_LEVELS`` price levels are live, or when there is no free
entry. A book without IO orders has one level per price level, so the rule is then
the same as counting levels.

A rejected record leaves every table bit-identical.

The auction
===========

When an end fires, the instrument enters the uncross phase. The scan considers every
band index with a regular level on either side, and the reference index 1,024 always.
IO orders follow the rules of Auction kinds and auction-only orders. At a candidate
``p``:

* demand is the quantity of the buy market and through queues plus the quantity of
  in-band buys at ``p`` and above;
* supply is the quantity of the sell market and through queues plus the quantity of
  in-band sells at ``p`` and below;
* volume is ``min(demand, supply)`` and surplus is ``demand - supply``.

The equilibrium is chosen in four steps: the highest volume, then the lowest absolute
surplus, then market pressure, then the reference. If every remaining candidate has a
positive surplus the highest wins, and if every one has a negative surplus the lowest
wins. Otherwise the candidate nearest 1,024 wins, and of two at equal distance the
one above 1,024.

Outside orders take no part in these sums.

The equilibrium beyond the band
-------------------------------

Above the top edge the supply is constant at the total supply S (the sell market and
through totals and every in-band sell), and the demand falls as through buys drop out
at their limits. The equilibrium therefore lies above the band exactly when the
in-band winner has a non-zero volume and a positive surplus, there is at least one
through buy, and the buy market and through totals together reach S. The low edge is
the mirror image: a non-zero volume and a negative surplus, at least one through sell,
and the sell market and through totals together reach the total demand D. Either
test that holds is a breach beyond the band on that side. It follows that an auction
that trades fills every through order of both sides completely.

One more book is a breach beyond the band. When S is zero, the buy side has market or
through orders and a sell rests beyond the top edge (in the sell outside queue), the
book is a breach on the high side, and the mirror case (D zero, sell market or
through orders, a buy in the buy outside queue) is a breach on the low side. With
market orders this is what the four steps give over every limit price. With through
orders alone it is conservative: the block does not compare the highest through buy
with the lowest outside sell, so such a book is treated as a breach even where those
two do not cross.

A breach beyond the band reports band index 2,047 (high side) or 0 (low side), a
beyond-band flag, a price of 0, and a volume of S (high side) or D (low side). It is
never reported at a price beyond the band.

Outcomes
--------

If the volume is zero and there is no breach beyond the band, the book does not
cross. The auction result reports no cross at the reference price, and the instrument
is handed off.

If the equilibrium lies outside the collar ``[COLLAR_LOW, COLLAR_HIGH]``, or there is
a breach beyond the band, and the extension count is below ``EXT_MAX``, an extension
notice is published, the collar is widened by ``EXT_STEP`` on the breached side
(clamped to the band), the count rises by one, the end moves to the end that fired
plus ``EXT_DURATION``, and the instrument enters extension, in which records are
accepted as in call and the book stays in place. If the count has reached
``EXT_MAX``, the auction result reports no trade and the instrument is handed off.

Otherwise the auction trades the volume at the equilibrium's price: the reference
price at index 1,024, and the limit price of the resting orders at any other index.
Each side is allocated in rank order: its market queue, then its through queue, then
its in-band levels from the best price towards the equilibrium, each in arrival order.
Every order is filled up to its remaining quantity until the side's volume is used, so
exactly one order per side may be filled partially. A fully filled order leaves the
book. The side opposite the surplus then fills IO orders as given under Allocation
with IO orders.

Residual export
---------------

Every outcome that hands the instrument off (a trade, no cross, and no trade after the
last extension) exports the instrument's residual book on the residual-book channel
and empties it, and an extension notice never does. Each resting order gives one
residual-order message (type 8, code 0), and an iceberg gives a second one (code 1)
right after it with its displayed quantity. CO and IO orders are expired instead, as
given under Expiry at hand-off. The buy side is exported first. Each side goes in
rank order: its market queue, its through queue, its regular in-band levels from the
best price, its IO levels from the best price, then its outside queue, each in
arrival order. Every exported order is
freed with its level, bitmap bit, totals and order-ID entry, so its client order ID
can be used again at once. The state message of the hand-off follows the last export
message, and a handed-off instrument has an empty book.

Held records
------------

A record for an instrument in the uncross phase, or for one that still has held
records, joins that instrument's hold list. The hold queue holds ``HOLD_DEPTH``
records shared by all instruments. A record that finds it full is rejected with
``HOLD_FULL``, so other instruments never wait. When the uncross ends, the state
message is published and the list is replayed, in arrival order, ahead of any later
record of that instrument.

Indicative publication
----------------------

During call and extension the block publishes each instrument's indicative price,
volume and imbalance on the market-data channel (type 9). The figures are those the
auction would give if the end fired now, found by the same rules on the same scan
unit: the equilibrium's price (or the reference price), its volume, and its surplus
as the imbalance quantity and side. A no-cross book gives the reference price, volume
0 and the imbalance of the whole book (D minus S), and a breach beyond the band gives
the beyond-band figures above. The imbalance always comes from the band: it is the
surplus of the in-band candidate that the four steps choose, also when the book
breaches beyond the band, and D minus S when no in-band candidate has a volume.

An instrument in call or extension is due for a scan when its book version differs
from the version at the start of its last finished scan, or it has not been scanned
since it entered the phase, and ``time_of_day`` has reached its last publication time
plus its ``IND_INTERVAL`` (an instrument that has not published since reset counts
its last publication time as 0). The interval compare samples ``time_of_day`` one
cycle late, so an instrument becomes due at the earliest in the cycle after
``time_of_day`` reaches that time. Due instruments are scanned one at a time in rotation, when
no uncross is waiting for the scan unit. A finished scan publishes only when its price,
volume, imbalance or flags differ from the instrument's last published figures, which
are forgotten each time the instrument enters call or extension. The publication time
is the value of ``time_of_day`` in the cycle in which the indicative message is handed
to egress, and two indicative messages of one instrument are never closer than its
``IND_INTERVAL``.

Records are never held for an indicative scan. A scan reads the book as it stood
when it started, and its message carries the low 16 bits of the book version at that
point, so its figures match exactly one book state. Changes to the instrument's book
while the scan runs never abandon it, however many levels they touch, so an
instrument whose book changes at every record still publishes. A scan that an
uncross preempts or whose instrument changes phase while it runs is abandoned and
counted in ``IND_ABANDONED``, and the instrument stays due. A scan whose equilibrium
is an in-band price other than the reference reads that price from a resting order
of the winning level after the scan. It is also abandoned when that read finds no
level of the instrument and side at that tick, or when the instrument's book changes
during each of 8 such reads in a row. A level that was emptied and created again at
the same tick while the scan ran does not abandon it, because the price is the
tick's price either way. An indicative whose instrument has left the call or
extension in which its scan started is dropped, so no indicative follows the
instrument's close, uncross or reopen. The state message of a random-end draw
counts as a phase change for this rule although the phase stays the same. It
abandons a running scan of the instrument, which stays due, and drops an indicative
of it not yet published. ``IND_INTERVAL`` of 0 allows a publication after every
change. Indicative scans never delay an uncross beyond its budget. Indicative work
takes only engine cycles that records and uncrosses leave free, so a record stream
that keeps the engine busy delays indicatives, never records.

Auction kinds and auction-only orders
=====================================

Every call belongs to an auction kind: opening, closing or volatility. Beside
regular orders, a call can take orders of two auction-only classes. A closing-only
(CO) order takes part in a closing auction exactly as a regular order does. An
imbalance-only (IO) order never sets the price and trades only against the surplus
that the regular orders leave at the equilibrium. Neither class reaches the
continuous matching engine. A feed without CO and IO orders, with ``AUCTION_KIND``
never written, gives exactly the messages and register values of release 1.0, apart
from ``VERSION``.

Auction kind
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Kind
     - Classes accepted in call and extension
   * - 0
     - opening
     - regular, IO
   * - 1
     - closing
     - regular, CO, IO
   * - 2
     - volatility
     - regular

``OPEN`` takes the kind staged in ``AUCTION_KIND``, from closed and from handed off
alike, and the instrument keeps it until its next ``OPEN`` that completes without a
fault. Every instrument's kind is 0 after reset. A ``CMD`` write of ``OPEN`` while
``AUCTION_KIND`` holds 3 answers ``pslverr``, raises ``CONFIG_ERROR`` and issues
nothing. You read an instrument's kind in ``PHASE`` bits 17:16. Every state message
carries its instrument's kind in byte 24, so the state message that announces a call
names the kind of that call.

Order class
-----------

Byte 6 of an add or modify is the order class: 0 regular, 1 CO, 2 IO. In a cancel and
a resync it is reserved and must be zero. An add or modify is rejected with ``FIELD``
when its class is above 2, and when it is an IO market order. A CO order may be a
limit or a market order. The class is kept with the order, and a modify whose class
differs from the order's own is rejected with ``MODIFY_CHANGE``.

An add or modify of class CO or IO is then checked against the instrument's auction
kind and the place of its price:

* ``CO_AUCTION`` (23) when the class is CO and the auction is not a closing auction;
* ``IO_AUCTION`` (24) when the class is IO and the auction is a volatility auction;
* ``IO_PLACE`` (25) when the class is IO and the limit price is through the band or
  outside it.

These checks run after ``HOLD_FULL`` (16) and before ``MODIFY_CHANGE`` (17), the one
exception to code order, and in code order among themselves. They are made when the
record passes the phase check, and for a held record when it is replayed, against the
instrument's kind at that point. A record reaches them only in call or extension,
because ``INSTR_STATE`` and the hold list come first, so a CO order is accepted only
in the call or extension of a closing auction, and an IO order only in the call or
extension of an opening or closing auction and only at an in-band price. A record
refused for its class never reaches the book. A CO add in an opening auction whose
client order ID is live is therefore rejected with ``CO_AUCTION``, not
``DUPLICATE_ID``, and the same holds with the order store or a table full. The same
add that arrives while its instrument uncrosses and finds the hold queue full is
rejected with ``HOLD_FULL``. A cancel carries no class and is never checked for one,
so you cancel a CO or IO order like any other.

The book
--------

A CO order rests where a regular order of its type and price rests (a level, or the
market, through or outside queue), and it behaves as a regular order in everything up
to hand-off. An IO order always rests at an in-band IO level, which is kept apart from
the regular level of the same price. A band index can therefore hold a regular and an
IO level on each side. The orders of an IO level keep arrival order, and the book
rules above (cancel, modify, icebergs and the order in which a modify keeps or loses
its place) apply to IO levels as they do to regular ones.

The block keeps one occupancy bitmap per class and side, four in all, so the
allocation never visits a band index that holds only levels of the other class.
Price levels, the count that ``NUM_LEVELS`` limits and ``LEVELS_LIVE`` reports, are
given under The level table. At full size, 8,192 price levels that each hold one
regular and one IO level take 16,384 of the level table's 32,768 entries and are
accepted. In the trigger budget, L counts every band index with a level of either
class on either side.

The auction with IO orders
--------------------------

IO orders take no part in choosing the price. Demand, supply, volume and surplus are
computed from regular and CO orders alone, by the rules of The auction, and a band
index is a candidate only when a regular level lies there on either side, or when it
is 1,024. A band index that holds only IO levels is never a candidate. The totals D
and S of the beyond-band test contain no IO quantity. The equilibrium p0, its volume
v0, its surplus s0, the collar check, the beyond-band test and the outcome are
therefore those of the same book without its IO orders.

IO demand at p0 is the quantity of IO buys at band index p0 and above, and IO supply
is the quantity of IO sells at p0 and below. When the auction trades (v0 is not zero,
p0 lies in the collar and there is no breach beyond the band), the IO orders on the
side opposite the surplus add an extra volume:

.. list-table::
   :header-rows: 1

   * - Surplus
     - Extra volume
     - Remaining imbalance
   * - s0 > 0 (buy surplus)
     - ``min(s0, IO supply)``
     - ``s0 - extra``
   * - s0 < 0 (sell surplus)
     - ``min(-s0, IO demand)``
     - ``s0 + extra``
   * - s0 = 0
     - 0
     - 0

The auction trades V = v0 + extra at the price of p0. IO orders on the surplus side
never trade, and neither do IO orders beyond p0. When v0 is zero no IO order trades,
and the outcome is the one the regular orders give (no cross, or a breach beyond the
band). Extensions and no-trade results are decided exactly as without IO orders, and
an extension keeps every IO order in the book.

As an example, take a regular buy of 500 at band index 1,030, a regular sell of 300
at 1,020, and IO sells of 150 at 1,025 and 100 at 1,035, with a collar that contains
1,030. The candidates are 1,020, 1,024 and 1,030 (1,025 holds only an IO level), each
with volume 300 and surplus +200, so the highest, 1,030, wins with v0 = 300 and s0 =
+200. The IO supply at 1,030 is 150, so the extra volume is 150, V is 450 and the
remaining imbalance 50 on the buy side. The regular sell and the IO sell at 1,025 are
filled completely, the buy is filled 450 of 500, and the IO sell at 1,035 does not
trade.

Allocation with IO orders
-------------------------

The surplus side is allocated as in Outcomes, filling V from its regular and CO
orders in rank order. Its eligible quantity is exactly ``v0 + |s0|``, so V never
exceeds it. The side opposite the surplus first fills its eligible regular and CO
orders in rank order. They total exactly v0 and are all filled completely. It then
fills the extra volume from its IO levels, from the best price towards p0 (buys from
the highest band index down, sells from the lowest up), each level in arrival order.
When s0 is zero, or no IO order of that side reaches p0, no IO order fills. Each side
still fills at most one order partially: on the surplus side a regular or CO order,
and on the opposite side an IO order. IO orders get execution reports (type 3) like
any other, at the auction price, and the buy and sell allocations each equal V.

With egress ready and nothing else competing, allocation issues one execution report
every 2 cycles also with IO orders in the book, however many band indices between
two fills hold only levels of the other class. The switch from the regular orders to
the IO levels of the opposite side adds at most 8 cycles to the allocation, once per
uncross.

Expiry at hand-off
------------------

CO and IO orders never reach the residual book. On every path to hand-off (a trade,
no cross, and no trade after the last extension) the residual export walks each side
in the order below. It sends a regular order's residual-order messages on the
residual-book channel as before, and it expires each CO and IO order with one purge
cancel (type 7) of code 1 on the channel of the order's own session.

1. The market queue.
2. The through queue.
3. The regular levels, from the best price.
4. The IO levels, from the best price.
5. The outside queue.

Each queue and level goes in arrival order, and the buy side goes first. CO orders
are expired at their place in the queues and regular levels, between the regular
orders around them. An expiry carries the order's side and type in byte 3, its
instrument, its remaining quantity as the quantity removed, its client order ID and
its limit price (0 for a market order), exactly as a close's purge cancel does apart
from its code. Each expiry is one message, also for an iceberg, so it costs 2 egress
cycles. The expired order is freed with its level, bitmap bit, totals and order-ID
entry as an exported order is, and it counts once in the book version. Expiries are
part of the residual export, so they follow every execution report of the uncross
and precede its state message.

An extension notice expires nothing. ``CLOSE`` purges CO and IO orders like any
other, with purge cancels of code 0, and never expires them. Its purge takes each
side's IO levels after its regular levels, in ascending band index.

Indicatives and the auction result
----------------------------------

An indicative carries p0's price, the volume V and the remaining imbalance in its
existing fields, with the extra volume computed as for the auction whenever v0 is not
zero and there is no breach beyond the band. An indicative shows the equilibrium also
outside the collar, and the extra volume is then computed there too. The imbalance
side bit follows the remaining imbalance and is clear when it is zero. A no-cross
book and a breach beyond the band give the figures of Indicative publication, which
contain no IO quantity. The extra volume is not published on its own, because the
indicative message has no room for it.

The auction result of a trade carries V in its volume field, and a result without
a trade carries v0, as it does without IO orders. The extra volume and the remaining
imbalance do not fit beside its other fields and are not published. The execution
reports of IO orders add up to the extra volume.

Egress messages
===============

Every message is 32 bytes in two beats, with ``tlast`` on the second beat and
``tkeep`` all ones.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - type
   * - 1
     - channel
   * - 2
     - code (per type)
   * - 3
     - bit 0 side, bit 1 order type
   * - 4-5
     - instrument
   * - 6-7
     - zero, except in types 8 and 9
   * - 8-11
     - channel sequence number
   * - 12-15
     - word (per type)
   * - 16-23
     - client order ID, or a 64-bit value (per type)
   * - 24-31
     - tail (per type)

Channels 0 to 15 are the sessions, 16 is market data and 17 the residual book. Each
channel numbers its messages from 1 after reset, modulo 2^32.

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Channel
     - Code
     - Word
     - Bytes 16-23
     - Tail
   * - 1
     - acknowledgement
     - record's session
     - record kind
     - record sequence number
     - client order ID (0 for resync)
     - bytes 24-27 quantity (add and modify: quantity; cancel: quantity removed;
       resync: 0), byte 28 bit 0 set when a modify kept the order's place, bytes
       29-31 zero
   * - 2
     - reject
     - see above
     - reason
     - record sequence number as received
     - client order ID as received
     - byte 24 record kind as received, the rest zero
   * - 3
     - execution report
     - order's session
     - 1 if the order is filled completely, else 0
     - fill quantity
     - client order ID
     - price
   * - 4
     - auction result
     - market data
     - flags: bit 0 no cross, bit 1 reference price, bit 2 no trade, bit 3 beyond
       the band
     - band index
     - volume
     - price (0 beyond the band)
   * - 5
     - extension notice
     - market data
     - bit 0 set when the high side was breached, bit 1 set for a breach beyond the
       band
     - new extension count
     - bits 10:0 new collar low, bits 26:16 new collar high, bits 42:32 candidate
       band index
     - candidate price (0 beyond the band)
   * - 6
     - state
     - market data
     - new phase
     - extension count
     - end time (call and extension), else 0
     - byte 24 the instrument's auction kind, bytes 25-31 zero
   * - 7
     - purge cancel
     - order's session
     - 0 for a close's purge, 1 for an expiry at hand-off
     - quantity removed
     - client order ID
     - price (0 for market orders)
   * - 8
     - residual order
     - residual book
     - 0 for the order, 1 for an iceberg's second message
     - code 0: remaining quantity; code 1: displayed quantity
     - client order ID
     - code 0: limit price (0 for market orders); code 1: remaining quantity in
       bytes 24-27, bytes 28-31 zero
   * - 9
     - indicative
     - market data
     - flags: bit 0 no cross, bit 1 reference price, bit 2 imbalance on the sell
       side, bit 3 beyond the band
     - bits 31:0 of the imbalance quantity
     - bits 47:0 volume, bits 63:48 bits 47:32 of the imbalance quantity
     - price (0 beyond the band)

Byte 3 carries the order's side and type in acknowledgements of adds and modifies,
rejects (bit 0 of the side byte and bit 0 of the type byte, as received), execution
reports, purge cancels and residual orders, and is zero elsewhere. In a residual
order, byte 3 bit 2 is set in both messages of an iceberg (a second message follows the
first), and byte 6 carries the order's session. In an indicative, bytes 6-7 carry the
low 16 bits of the book version at the scan's start. The imbalance side bit is clear
when the surplus is zero. In a reject, bytes of the frame that were not
received, or whose ``tkeep`` bit was low, read as zero. An acknowledgement of a
resync carries instrument 0. Bytes 4-5 carry
the instrument in every message except a reject of a frame that failed a framing check
before its instrument could be read, where they carry the field as received.

For a no-cross result, the band index is 1,024, the volume 0 and the price the
reference price. The reference-price flag is set when the result is at band index
1,024, so a no-cross result carries both flags and a result beyond the band never
does, even with a reference price of 0. The indicative's reference-price flag follows
the same rule. For a no-trade result, the band index, volume and price are the
candidate's, or the beyond-band figures.

Ordering
========

The egress stream is the order in which the book changed. The following holds:

* Messages of records appear in record arrival order, except that held records
  appear when their list is replayed.
* A command's state message keeps its place in arrival order among the messages of
  all records, and a held command's comes when its list is replayed. Of a ``CLOSE``,
  this holds for the closing message. Its purge cancels and its closed message
  interleave freely with other instruments' messages (below).
* One instrument's uncross messages (auction result or extension notice, its
  execution reports, and the state message) follow the messages of every record of
  that instrument stamped before the end, and precede those of its held records.
* Within an uncross, the auction result comes first and the state message last. The
  buy side's execution reports keep rank order, and so do the sell side's. The
  interleaving of the two sides is free. The residual export comes after every
  execution report and before the state message, in the export order above.
* The interleaving of one instrument's uncross messages with the messages of other
  instruments' records is free.
* A close's state message (closing), its purge cancels and its final state message
  (closed) keep that order. The purge cancels come from the market queue, the through
  queue, the outside queue, the regular levels in ascending band index and then the
  IO levels in ascending band index, of the buy side and then the sell side, each
  queue and level in arrival order, and their interleaving with other instruments'
  messages is free.
* Uncrosses start in the order in which their ends are taken (Time stamps and
  auction membership), so of several instruments whose ends fire in one cycle, the
  lowest instrument's uncross starts first. Uncrosses are decided one at a time, and their auction
  results and extension notices come in the order in which they started. An
  auction result or extension notice may come while an earlier uncross still
  allocates, exports its residual book or waits for its state message, and while
  a close's purge runs. Its execution reports and residual export follow those of
  every earlier uncross. Allocations, exports and purges run one at a time, and a
  purge starts only when no decided uncross is waiting for its allocation. The
  state message that ends an uncross, and the closed state message that ends a
  purge, come after that job's own messages. Their place among the messages of
  other jobs, their state messages included, is free.
* An indicative message sits in the commit order like any other, after every change
  to its instrument's book that its version counts.

Registers
=========

Registers are 32 bits wide. Reserved bits read as zero, and writes to them are
ignored. A read or write of an unmapped address, or a write to a read-only register,
completes with ``pslverr``. Partial writes follow ``pstrb``. Every access completes
without wait states except a ``CMD`` write, which takes one, or up to 32 for a
``CONFIGURE`` while the staged settings are checked (see Ports, APB timing).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x42574155
   * - 0x004
     - ``VERSION``
     - RO
     - bits 31:16 major and 15:0 minor release number, 0x00010004 for release 1.4
   * - 0x008
     - ``GEOMETRY``
     - RO
     - bits 15:0 ``NUM_INSTRUMENTS``, 23:16 log2 ``NUM_ORDERS``, 31:24 log2 ``NUM_LEVELS``
   * - 0x00C
     - ``STATUS``
     - RO
     - bit 0 initialization done, bit 1 a command is in flight
   * - 0x010
     - ``IRQ_RAW``
     - RW1C
     - raw interrupt bits
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - enables, reset 0
   * - 0x018
     - ``IRQ_STATUS``
     - RO
     - ``IRQ_RAW & IRQ_ENABLE``
   * - 0x01C
     - ``STASH_THRESHOLD``
     - RW
     - bits 3:0, reset 6
   * - 0x020
     - ``MAX_QUANTITY``
     - RW
     - reset 1,000,000,000
   * - 0x024
     - ``ORDERS_LIVE``
     - RO
     - live orders
   * - 0x028
     - ``LEVELS_LIVE``
     - RO
     - live price levels (levels of either class at one instrument, side and band
       index count once)
   * - 0x02C
     - ``STASH_USE``
     - RO
     - bits 3:0 order-ID stash entries in use, bits 11:8 level stash entries in use
   * - 0x030
     - ``HOLD_USE``
     - RO
     - bits 8:0 records held now, bits 24:16 high-water mark since reset
   * - 0x034
     - ``QUARANTINE``
     - RO
     - bit ``s`` set while session ``s`` is quarantined
   * - 0x038
     - ``IND_PUBLISHED``
     - RW
     - indicative messages published; any write clears it; wraps to 0
   * - 0x03C
     - ``IND_ABANDONED``
     - RW
     - indicative scans abandoned; any write clears it; wraps to 0
   * - 0x040
     - ``CMD``
     - RW
     - bits 6:0 instrument, bits 9:8 command (1 configure, 2 open, 3 close); a write
       issues the value that the register holds after the write
   * - 0x044
     - ``CMD_STATUS``
     - RO
     - bits 1:0 result of the last completed command (0 ok, 1 bad state, 2 bad
       configuration), bits 14:8 its instrument, bit 16 set once any command has
       completed
   * - 0x048
     - ``PHASE_SELECT``
     - RW
     - bits 6:0 instrument to read in ``PHASE``; ``PHASE`` reads 0 while it is not
       below ``NUM_INSTRUMENTS``
   * - 0x04C
     - ``PHASE``
     - RO
     - bits 2:0 phase, bit 4 command in flight, bits 15:8 extension count, bits
       17:16 auction kind
   * - 0x080
     - ``TIER_COUNT``
     - RW
     - bits 2:0, 1 to 4
   * - 0x084
     - ``LOT_SIZE``
     - RW
     - non-zero
   * - 0x088, 0x08C
     - ``LOT_RECIP``
     - RW
     - 33 bits, ``ceil(2^32 / LOT_SIZE)``
   * - 0x090, 0x094
     - ``REF_PRICE``
     - RW
     - 64 bits
   * - 0x098, 0x09C
     - ``MAX_PRICE``
     - RW
     - 64 bits, prices must be below it
   * - 0x0A0
     - ``COLLAR``
     - RW
     - bits 10:0 low, bits 26:16 high, with low at most 1,024 and high at least 1,024
   * - 0x0A4
     - ``EXTENSION``
     - RW
     - bits 10:0 step, bits 23:16 maximum count
   * - 0x0A8, 0x0AC
     - ``EXT_DURATION``
     - RW
     - 64 bits, nanoseconds
   * - 0x0B0, 0x0B4
     - ``END``
     - RW
     - 64 bits, end time used by ``OPEN``
   * - 0x0B8, 0x0BC
     - ``RANDOM_WINDOW``
     - RW
     - 40 bits (bits 7:0 of the second word), nanoseconds; 0 disables the random
       end
   * - 0x0C0
     - ``RANDOM_SEED``
     - RW
     - 32 bits, loaded into the LFSR by ``CONFIGURE``
   * - 0x0C4
     - ``IND_INTERVAL``
     - RW
     - 32 bits, minimum nanoseconds between two indicatives of the instrument
   * - 0x0C8
     - ``AUCTION_KIND``
     - RW
     - bits 1:0, auction kind used by ``OPEN`` (0 opening, 1 closing, 2
       volatility); a ``CMD`` write of ``OPEN`` while it holds 3 is refused
   * - 0x100 + 0x20 t
     - ``TIER[t].LOWER``
     - RW
     - 64 bits in two words
   * - 0x108 + 0x20 t
     - ``TIER[t].TICK_SIZE``
     - RW
     - 32 bits, non-zero
   * - 0x10C + 0x20 t, 0x110 + 0x20 t
     - ``TIER[t].RECIP``
     - RW
     - 41 bits, ``ceil(2^40 / TICK_SIZE)``
   * - 0x114 + 0x20 t, 0x118 + 0x20 t
     - ``TIER[t].BASE_TICK``
     - RW
     - 42 bits
   * - 0x200 + 4 r
     - ``REJECT_COUNT[r]``
     - RW
     - rejects with reason ``r`` (1 to 25, up to offset 0x264); any write clears
       it; wraps to 0

Register words with a 64-bit value take the low half at the lower address. Offset
0x11C + 0x20 t and ``REJECT_COUNT[0]`` are unmapped, and staging registers
reset to 0. ``CMD`` reads back the last value written, whether or not it was issued.
A write to ``REJECT_COUNT[r]`` clears it whatever the data and strobes. A reject is
counted in the cycle after the last beat of its message moves. A 64-bit
value takes effect when a command reads it, so the order of the two writes is free.

``CONFIGURE`` also copies ``RANDOM_WINDOW`` and ``IND_INTERVAL`` into the
instrument's tables and loads its LFSR. A window of 2^40 - 1 ns is about 1,100 s.

A ``CMD`` write answers ``pslverr``, raises ``CONFIG_ERROR`` and issues nothing when
the instrument is not below ``NUM_INSTRUMENTS``, when the instrument already has a
command in flight, when the command is 0, when four issued commands are still
waiting to enter the record path, or for a configure when the staged settings
fail the checks below. The configure checks, applied to the tiers below the tier count, are:
tier count 1 to 4, lower bounds strictly ascending as signed values, non-zero tick sizes, each reciprocal equal to ``ceil(2^40 / TICK_SIZE)``,
non-zero lot size, lot reciprocal equal to ``ceil(2^32 / LOT_SIZE)``, and the collar
around 1,024. Staging registers keep their values, and a write to them while a
command is in flight answers ``pslverr``.

Commands that are issued complete with a result in ``CMD_STATUS`` and raise
``COMMAND_DONE``. ``OPEN`` completes with bad state unless the instrument is closed or
handed off, and with bad configuration when it opens from closed and the instrument
has not been configured since reset, or the reference price is out of range or off
tick. ``CONFIGURE`` completes with bad state unless the
instrument is closed, and ``CLOSE`` with bad state when it is already closed. A
``CLOSE`` that is carried out completes when the instrument reaches closed, after its
purge. A command that fails changes nothing and publishes nothing.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``HOLD_OVERFLOW``
     - a record is rejected with ``HOLD_FULL``
   * - 1
     - ``STASH_HIGH``
     - at the end of every cycle in which either stash holds more entries than
       ``STASH_THRESHOLD``
   * - 2
     - ``TABLE_FULL``
     - a reject with reason 20, 21 or 22
   * - 3
     - ``QUARANTINE``
     - a session is quarantined
   * - 4
     - ``CONFIG_ERROR``
     - a ``CMD`` write is refused, or a command completes with a fault
   * - 5
     - ``COUNTER_WRAP``
     - a reject counter wraps
   * - 6
     - ``COMMAND_DONE``
     - a command completes

Bits 0 and 2 to 6 are set by events. ``STASH_HIGH`` compares the two fields of
``STASH_USE`` with ``STASH_THRESHOLD`` as they stand in each cycle, so a
write-one-to-clear leaves it set while either stash stays above the threshold. It
follows a change of stash use or of ``STASH_THRESHOLD`` one cycle late. A read whose
setup phase is in the cycle after a ``STASH_THRESHOLD`` write therefore finds the
bit as the old threshold left it, and a read one cycle later finds it set when the
new comparison holds.

Reset and initialization
========================

There is one clock domain, and ``rst_n`` resets all of it. The reset is
synchronous, so the block is reset at every rising edge of ``clk`` at which
``rst_n`` is low. In the first cycle in which ``rst_n`` is high again, every
register reads its reset value and APB transfers are served, so a setup phase in
that cycle completes in the next cycle without wait states. The block then clears
the valid bits of its tables, which takes at most
``max(OID_BUCKETS, LVL_BUCKETS, 32 * NUM_INSTRUMENTS) + 64`` cycles (8,256 at full size).
Until ``STATUS`` bit 0 is set, ``s_axis_tready`` and ``m_axis_tvalid`` stay low.
Commands written in that time are accepted and run once it ends.

``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` are low in every cycle in
which ``rst_n`` is low, so no beat moves and no transfer completes at an edge that
resets the block. ``s_apb_pready`` also stays low after the reset until the first
transfer after it completes. A transfer that has its setup phase, a wait state or
its access phase in a cycle in which ``rst_n`` is low loses what was decided for
it. The block decides it again in the first cycle in which ``rst_n`` is high, as
if that cycle were its setup phase, and it completes one cycle later, or after its
wait states for a ``CMD`` write. In a cycle in which ``rst_n`` is low,
``s_apb_prdata`` and ``s_apb_pslverr`` can hold a response that does not
complete, so you read them only with ``s_apb_pready``. Reset in mid-traffic
discards any partly received frame and any message not yet sent, clears every session,
phase, counter and table, and restarts the channel sequence numbers at 1. A message
whose first beat has moved when the reset comes is cut short, so the sink sees that
beat without ``tlast`` and must drop it.

Budgets
=======

The uncross decision must come within L + 64 cycles of the cycle in which
``time_of_day`` reaches an end, where L is the number of distinct in-band prices with
a level on either side, for a trigger that finds no other uncross in the scan unit,
no other uncross whose end came earlier or in the same cycle still undecided, and
fewer than 16 decided uncrosses waiting for allocation, with egress ready. This
holds while another instrument allocates, exports or purges: the decision is
published as its auction result or extension notice while that work goes on, and
only the instrument's execution reports and export wait for it. Allocation
issues one execution report every 2 cycles when egress is ready and nothing else
competes. The record path takes a record every 6 cycles or better on average, with
modifies in the mix, and a record of any one kind at least every 8 cycles, so a
full-rate feed of that kind alone is carried. Both are measured at the ports as a
backlog held behind a stalled egress drains with egress ready. The residual export sends one message every 2 cycles when
egress is ready and no records of other instruments compete (see Where requests
meet), so an order costs 2 egress cycles and an iceberg 4. An allocation, export
or purge pauses while another instrument's uncross is scanned, from its ``UNCROSS``
until its auction result or extension notice is on its way, so that the result
meets the budget above. Records of other instruments and indicative scans pause for
the same reason, from the cycle the engine admits the ``UNCROSS`` until it admits the
result (see Where requests meet).
The microarchitecture document, section Budgets, spends the 64 cycles stage by stage
and gives each RAM's accesses per operation.

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Records of one instrument and its end
     - Decided by stamps, as above; a cancel, add or modify stamped one below the
       (drawn) end is in the auction, and one stamped at the end is held
   * - A command and its instrument's end
     - Free near the end, with the outcomes in Commands that meet an end
   * - A cancel or modify of an order that an uncross is allocating
     - Held, and replayed after the export, when the instrument is handed off, so
       it is rejected with ``INSTR_STATE``
   * - An indicative scan and an uncross
     - The uncross preempts the scan, which is abandoned
   * - An indicative scan and records of its instrument
     - The records are never held; the scan reports its start view
   * - Ends of several instruments in one cycle
     - Lowest instrument first
   * - An end and another instrument's allocation, export or purge
     - The end's auction result or extension notice is published while the other
       instrument's work runs; its execution reports and export follow that
       work. Up to 16 decided uncrosses wait for
       allocation, and a further decision waits in the scan unit
   * - A command and records of its instrument
     - A record whose last beat is accepted before the cycle in which the ``CMD``
       write completes is ahead of the command, and every later record is behind it
   * - A ``MAX_QUANTITY`` write and records received around it
     - A record whose last beat is accepted after the write completes is checked
       against the new value, and for an earlier record the value is free
   * - An uncross and other instruments' records
     - Free interleaving of their messages. From the cycle the engine admits the
       ``UNCROSS`` until it admits the auction result or extension notice, the
       records wait, unless 16 decided uncrosses already wait for allocation. A
       waiting record lets at most seven operations of allocation go ahead of it
       in that time. At a full-rate feed this can lower
       ``s_axis_tready`` during the scan of a book with many prices
   * - A residual export or a close's purge and other instruments' records
     - Free interleaving of their messages. The records go first, except while an
       uncross is decided (above). A record waits for at most seven export, purge,
       fence or done operations that the engine admits after the record reaches it,
       so a full-rate feed keeps flowing (``s_axis_tready`` low on at most 2% of
       cycles), and the export or purge takes the engine time the records leave
   * - Held records and new records of the same instrument
     - Held records first
   * - A second command for one instrument
     - Refused with ``pslverr``
   * - Staging writes while a command is in flight
     - Refused with ``pslverr``
   * - A register change and a read of that register
     - The read returns the value in the cycle of its setup phase, and a change in
       a later cycle of the transfer is seen by the next read
   * - Reject counter increment and an APB write to it in the cycle in which the
       write completes
     - The write wins (the same for ``IND_PUBLISHED`` and ``IND_ABANDONED``)
   * - ``IRQ_RAW`` set and write-one-to-clear in the cycle in which the write
       completes
     - The set wins
   * - A CO or IO record that fails a class check and a later check (duplicate or
       unknown ID, store or table full, a side, type or class change)
     - The class code (23 to 25)
   * - A CO or IO record that fails a class check and ``INSTR_STATE`` or
       ``HOLD_FULL``
     - ``INSTR_STATE`` or ``HOLD_FULL``; the class is checked only when the record
       is applied
   * - A held CO or IO record and an ``OPEN`` held ahead of it that changes the
       auction kind
     - The ``OPEN`` is applied first, and the record is checked against the new kind
       at its replay
   * - A held CO or IO record with no ``OPEN`` ahead of it in the hold list, and an
       uncross that hands off
     - Replayed while handed off and rejected with ``INSTR_STATE``
   * - A held CO or IO record and an extension
     - Replayed in extension and checked against the unchanged kind
   * - A cancel or modify of a CO or IO order and the hand-off that expires it
     - Held, and replayed after the export, so it is rejected with ``INSTR_STATE``
   * - ``CLOSE`` and resting CO or IO orders
     - Purged with code 0 like any order; applied after an uncross that hands off,
       the close finds them already expired
