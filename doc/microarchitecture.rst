==============================
Bellwort-AUE microarchitecture
==============================

This document describes how ``bw_top`` is built from its units and fixes the
contract at every boundary between them. The external behaviour is given in the
interface specification, which decides wherever the two disagree. Field layouts of
every bus named here are in ``rtl/bw_defs.vh``.

Block diagram
=============

::

   s_axis -> bw_ing -> bw_prc -> bw_ctl -> +---------------- bw_eng ----------------+ -> bw_egr -> m_axis
                ^         ^       | ^      | op arbiter -> bw_oid -> bw_ost          |
                |         |       | |      |              bw_lvl  bw_bmp  bw_agg    |
                |       bw_csr <--+ +------| commit notices                          |
                |      (APB4)              +---------^-------------------^-----------+
                |                                    | scan ports        | walker ports, uncross ops
                +-- stamp front                    bw_unx ---------> bw_alc
                                                     ^ |
                                    jobs, figures    | v     indicative ops, version port
                                                   bw_ind ------------------------> bw_eng

One clock, one synchronous active-low reset. Every unit registers its outputs
towards the next unit, except where a port below says otherwise.

Units and owners of state
=========================

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - State
   * - ``bw_ing``
     - Beat assembly, framing, CRC, field ranges, sessions, stamp
     - session table in flops, stamp FIFO
   * - ``bw_prc``
     - Command merge, tier selection, tick and lot conversion, placement
     - tier table RAM, band base per instrument
   * - ``bw_ctl``
     - Phase machine, ends, random end draws, hold queue, record ops, state ops
     - phases, ends, extension and random end state in flops, extension and
       reference tables, hold queue RAM
   * - ``bw_eng``
     - Op arbiter and the in-order book engine
     - see below
   * - ``bw_oid``
     - Order-ID cuckoo table
     - 8 way RAMs, stash in flops
   * - ``bw_ost``
     - Order store, free list, queues, op sequencing and message building
     - field-split order RAMs, free list RAM
   * - ``bw_lvl``
     - Level table
     - 8 way RAMs, stash in flops
   * - ``bw_bmp``
     - Occupancy bitmap, next-set-bit search
     - row RAM, summaries in flops
   * - ``bw_agg``
     - Market, through and outside queues, in-band totals
     - 256-entry RAM
   * - ``bw_unx``
     - Equilibrium scan and decision, for uncross and indicative jobs
     - pipeline registers, job FIFO, indicative start view (two 2,048-entry RAMs and
       saved marks in flops)
   * - ``bw_ind``
     - Indicative scheduling, last figures, indicative ops
     - per-instrument flag vectors in flops, version, time, interval, reference
       price and figure tables in RAMs
   * - ``bw_alc``
     - Allocation walkers, purge walker, uncross op issue
     - walker state
   * - ``bw_egr``
     - Channel sequence numbers, beat split
     - output FIFO, 18 counters
   * - ``bw_csr``
     - APB4 registers, staging, commands, counters, interrupts
     - flops

Shared modules: ``bw_ram_sp`` (one port, read data one cycle after a read, held
until the next read), ``bw_ram_1r1w``, ``bw_fifo`` (flops, data at the head visible
combinationally), ``bw_op_fifo`` (a ``bw_fifo`` of ops that also tells whether an
entry held at its last mark is of a given instrument), ``bw_crc32_step`` (reflected CRC over whole bytes, with the
polynomial as a parameter). Every memory goes through a RAM wrapper.

The RAM wrappers hold one behavioural array. When ``BW_SRAM_MACROS`` is defined,
as synthesis for layout defines it, an array of more than 4,096 bits is built from
ASAP7 macros instead (``bw_ram_sp_tiles``, ``bw_ram_1r1w_tiles``): the low address
bits go to every macro, the high bits select a row of macros, and a registered row
select picks the read data. A behavioural array whose depth is not a power of two
(the 384-entry hold queue links) is read through a view of the whole address span
whose words past the end repeat the last word, so that no read passes the end.

Record path
===========

Tokens travel from ``bw_ing`` through ``bw_prc`` to ``bw_ctl`` as ``BW_TOK_W``-bit
words with valid and ready. Every frame gives exactly one token. A token with a
non-zero ``REASON`` is a reject and only travels on. ``CHANNEL`` is the channel its
reply goes to. The raw instrument, kind, side and order type fields are kept for
rejects.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``tok_*``: ``valid``, ``ready``, ``data``
     - ing
     - prc
     - token with ``KIND``, ``REASON``, ``CHANNEL``, record fields and ``STAMP``
   * - ``cmd_valid``, ``cmd_ready``, ``cmd_instrument``, ``cmd_code``,
       ``cmd_frames``
     - csr
     - prc
     - command to merge into the token stream (``IS_CMD`` set), with the frame
       count sampled in the cycle its ``CMD`` write completed
   * - ``frame_count``
     - ing
     - csr
     - frames whose last beat was accepted before this cycle, 16 bits, wrapping
   * - ``tok_*`` with ``PLACE`` and ``TICK``
     - prc
     - ctl
     - priced token
   * - ``stamp_front_valid``, ``stamp_front``
     - ing
     - ctl
     - stamp of the oldest record whose last beat ing has accepted and whose phase
       check ctl has not finished
   * - ``stamp_pop``
     - ctl
     - ing
     - a record passed the phase check (commands are not counted)
   * - ``instr_closed[NUM_INSTRUMENTS]``
     - ctl
     - prc
     - instrument is closed; prc writes its tables and places the band only then

``bw_ing`` holds up to 32 stamps and lowers ``s_axis_tready`` while 32 are
outstanding. ``bw_prc`` never holds more than 16 tokens and takes an item every third
cycle at most, which is the rate of its two shared multipliers. ``bw_prc`` counts the record tokens it takes from ``bw_ing`` and takes a waiting
command exactly when that count equals the command's frame count, ahead of any later
record, so a command follows every record framed before its write and precedes every
later one. Staging settings reach ``bw_prc`` and ``bw_ctl`` as
plain wires from ``bw_csr`` (``cfg_*``), which are stable while any command is in
flight.

``bw_prc`` answers an ``OPEN`` from closed by converting ``cfg_ref_price`` as a limit
price, storing ``band base = G(ref) - 1024`` and setting ``CMD_RES`` to bad
configuration when it fails. ``CONFIGURE`` writes its tier table when the instrument
is closed. It places a limit add or modify with ``PLACE`` and ``TICK`` and applies
codes 12 to 14, with code 14 for the quantity and the displayed quantity of every add
and modify.

Each priced item passes the forward multiplier (a product by a reciprocal) and then
the back multiplier (the quotient times the divisor, compared exactly) three times,
one cycle apart: for the price offset against the tick size, for the quantity and for
the displayed quantity against the lot size. A displayed quantity of 0 gives a
quotient of 0 and passes. Codes 9 to 11 come from ``bw_ing`` for adds and modifies
alike, and ``bw_ctl`` sends an accepted modify as a ``MODIFY`` op that is held and
replayed as any record.

Phase control
=============

``bw_ctl`` keeps each instrument's phase, end, extension count, collar and random end
state in flops, and the extension settings, the random window and the reference price
in two small tables that a ``CONFIGURE`` or ``OPEN`` writes. One event runs at its
execute stage per cycle. The select stage picks, in this order: a done notice, a
finished draw, an end that the comparators found, a held record being replayed, and
a new token.

.. list-table::
   :header-rows: 1

   * - Signal
     - To
     - Meaning
   * - ``instr_open[NUM_INSTRUMENTS]``
     - ind
     - instrument is in call or extension
   * - ``ind_cfg_valid``, ``ind_cfg_instrument``, ``ind_cfg_interval``
     - ind
     - pulse when a ``CONFIGURE`` is applied, with the staged ``IND_INTERVAL``
   * - ``ind_ref_valid``, ``ind_ref_instrument``, ``ind_ref_price``
     - ind
     - pulse when an ``OPEN`` from closed writes the reference price table, with
       the staged ``REF_PRICE``
   * - ``instr_closed[NUM_INSTRUMENTS]``
     - prc
     - instrument is closed

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bw_ctl``
     - token FIFO, extension and reference tables, and the connections of the units
       below
   * - ``bw_ctl_send``
     - op FIFO, the ``UNCROSS`` lane, and the room and ready of the execute stage
   * - ``bw_ctl_select``
     - select stage and the execute stage registers
   * - ``bw_ctl_exec``
     - decision for the event at the execute stage (record, command, fired end,
       finished draw or done notice), the op it sends, and the stamp, command
       result, overflow and configure outputs
   * - ``bw_ctl_phase``
     - each instrument's phase, end, extension count, collar, LFSR, undrawn and
       pending bits and auction kind, the end extension, and the phase readout
   * - ``bw_ctl_ends``
     - end comparators and the queue of ends waiting to fire
   * - ``bw_ctl_draw``
     - random end draws and the queue of finished draws
   * - ``bw_ctl_done``
     - done notice queue
   * - ``bw_ctl_hold``, ``bw_ctl_replay``
     - hold queue and the replay of held lists

An end is due once its comparators show it reached and no record stamped below it
is ahead of the phase check. ``bw_ctl_ends`` keeps the due ends in generations, one
per cycle in which new ends became due, and offers the lowest instrument of the
oldest generation to the select stage. When the op output is stalled, a later end
therefore never overtakes one that waits, which keeps the start order of uncrosses
to the order in which their ends fired. Up to 8 generations wait apart. Ends that
become due while 8 generations already wait join the youngest one and are taken
in instrument order among its members.

Done notices wait in ``bw_ctl_done``, one per instrument, and the lowest
instrument's notice is offered to the select stage first. A record or command of an
instrument that is uncrossing, or that already has held records, joins that
instrument's list in the hold queue (``bw_ctl_hold``). ``bw_ctl_replay`` keeps one
replay request per instrument, set when a done notice or a finished draw finds the
list not empty, and replays one list at a time, lowest instrument first. A done
notice sets no request while its instrument's list is already replaying, because
that replay drains the list (a ``CLOSE`` replayed from the list sends its closed
state while the records behind it are still replayed). It reads
the next entry while the previous one is at the execute stage. The select stage
alternates between a replayed record and a new token when both wait.

Ops leave through ``bw_ctl_send``. Every op but ``UNCROSS`` goes into a four-entry op
FIFO. An ``UNCROSS`` op goes into a lane of its own, a one-entry register with its own
valid and ready into the engine, and the execute stage holds a fired end only while
the lane is full. The select stage takes a done notice, a finished draw, a replayed
record or a new token only while the op FIFO holds at most two ops, so the op of the
event always finds room and the execute stage never holds a record that waits for
the FIFO. A fired end is taken whenever the execute stage moves. An end that fires
while a hold-list replay keeps the record path full is therefore taken at once and
does not queue behind the records already sent. The lane offers its op to the
engine once every op of the same instrument that was in the op FIFO when the lane
was loaded has left. Ops pushed later stay behind it, because the arbiter grants
the lane first. An ``ACK`` and a ``REJECT`` whose raw instrument number is 128 or more
belong to no instrument, although the low bits of the number fill their instrument
field. The op FIFO flags them at the push and leaves them out of the search, so they
never hold an ``UNCROSS`` op back.

Random end
----------

Each instrument has a 32-bit LFSR (reset to 1, loaded by ``CONFIGURE``), an undrawn
bit that ``OPEN`` sets when the configured window is not zero, and a pending bit.
When an end fires for an instrument whose undrawn bit is set, the execute stage sends
no ``UNCROSS``. It clears the undrawn bit, sets the pending bit and starts the draw
in ``bw_ctl_draw``, which multiplies the window by the LFSR in ``bw_mul_pipe`` (one
draw per cycle, 6 cycles), adds bits 71 to 32 of the product to the end in two
halves and writes the instrument's end. The instrument then joins a queue of
finished draws, as deep as there are instruments, so any number of instruments can
draw at once. When the select stage takes it, the execute stage steps the LFSR,
clears the pending bit, sends ``STATE`` with the current phase, count and drawn end,
and asks for a replay of the hold list.

While the pending bit is set, the end comparators skip the instrument, and a new
record or command of it waits at the execute stage instead of joining the hold list,
which may be full. The waiting token compares its stamp with the end again every
cycle, and the stage meanwhile publishes finished draws from the queue (so the draw
it waits for cannot be stuck behind it). The draw's state message therefore sits
after the records stamped below the scheduled end and before every later one. A
held record replayed during a draw stops the replay, which resumes after the draw.
An extension writes its end without a draw, because the undrawn bit is already
clear.

Engine ops
==========

``bw_ctl`` sends record ops, and ``UNCROSS`` ops on their own input, and ``bw_alc``
sends uncross ops, as ``BW_OP_W``-bit words with valid and ready into ``bw_eng``. The arbiter's order depends on the uncross op
that waits. Against ``FILL`` and the result ops it grants uncross ops first, but gives
record ops at least one grant in every four in which both wait. Against ``EXPORT``,
``PURGE``, ``FENCE`` and ``DONE`` (the light ops) it grants record ops first. A light
op granted while no record op waits opens a burst, in which the next seven light ops
also go ahead of record ops. The burst ends after those seven, at a record grant
(when the uncross input has no op ready) or at an uncross op that is not light.
An ``UNCROSS`` op on its own input does not wait for a burst, because the trigger
budget runs from its end. It goes at the next grant ahead of every record op and every
light op. Before that op is sent, its end already waits for the record ops ahead of it,
so phase control raises ``end_waiting`` (a register in ``bw_ctl_send``) from three
cycles after ``time_of_day`` reaches the end of an instrument in call or extension until
the cycle after the lane that holds the end's ``UNCROSS`` op empties. While the flag is
set no burst runs, so a waiting record op goes at the next grant unless a light op is owed
its turn. Phase control also marks, with ``record_next`` (a register in ``bw_ctl_select``),
the first cycle of a token at its execute stage, in which the token's op can enter the op
FIFO. While the flag is set the arbiter grants no light op in such a cycle, so that the
record op does not find the op register holding a light op that the order store cannot
take yet. A light op owed its turn is held the same way, but no record op goes ahead of
it meanwhile, and the hold lasts only until the op FIFO holds three ops, at which phase
control stops taking tokens. While ``end_waiting`` is set and no uncross is decided, the
arbiter also leaves the first three free grants after each record grant empty rather
than give them to a light op that is not owed its turn. The end's ``UNCROSS`` op can
leave its lane in the next cycle, and it would otherwise wait while the op register
holds a light op that the order store takes only after it has read that op's level
again. The count starts again only at the next record grant, so while no record op
comes, a waiting end costs a light op three free grants at most. The book engine checker
and the arbiter proof assert that bound. Outside a burst a waiting light
op gets at least one grant in every 32 in which both wait. The reason is under Port
budget. A light op that has waited for 31 record or ``UNCROSS`` grants is owed its turn.
It then lets one ``UNCROSS`` op pass, so that the lane never waits for a whole order store op, and takes the next grant. A record op that
waits therefore sees at most seven uncross grants before its own, an ``UNCROSS`` op at
most one light grant (only after another ``UNCROSS`` op passed that light op), and a
light op that waits sees at most 31 record grants, or 32 record and ``UNCROSS`` grants
in all. Inside the window described below one more record op can go first, after
seven uncross grants. A light op granted while an
``UNCROSS`` op waits is not counted against the record op, because it is taken from the
``UNCROSS`` ops' share, which record ops wait for in any case. The book engine checker
asserts these bounds. The arbiter holds the granted
op in a register, which the order store takes one cycle after the grant at the
earliest, and grants again in the cycle that the register empties.

These shares change while an uncross is decided. From the grant of an ``UNCROSS``
op until the engine takes allocation's auction or extension op for it, the arbiter
grants the uncross input first, and a later ``UNCROSS`` op ahead of everything but an
owed light op that another ``UNCROSS`` op has already passed. Record ops wait, and get one grant after seven
uncross grants in a row, so the bound of seven still holds. That grant also waits while
an ``UNCROSS`` op of the phase unit waits, so only an owed light op goes ahead of it. Indicative ops wait. No
record op is then admitted behind the ``UNCROSS`` op, the engine drains while the
scan runs, and the auction op, and the allocation op presented ahead of it, find no
record op in their way. The arbiter opens the window itself, counting
the ``UNCROSS`` ops it has granted until their commit notices, and allocation keeps
it open from the notice with ``uncross_due`` (see Allocation modules). At most seven
``UNCROSS`` ops are open at once (one each in the arbiter's register, the order store's
slot, next and current, and three notices in the message queue behind a message that
egress holds), and the count has four bits. The book
engine checker asserts the window's rules.

The order store takes an ``UNCROSS`` op into a one-entry slot beside its two-entry op
queue, with ready low only while the slot is full. The slot goes next ahead of the
queue once every queued op of the same instrument that was there when the slot was
loaded has left. When the next op, which may have sent its order-ID lookup already,
is of another instrument and is not an ``UNCROSS`` op, it is parked with its lookup
state, the ``UNCROSS`` op takes its place, and the parked op goes next again as soon
as the ``UNCROSS`` op has loaded, ahead of the slot and the queue. A sent lookup stays
valid, because an ``UNCROSS`` op writes no order-ID entry, and its result waits in the
lookup FIFO. An ``UNCROSS`` op therefore waits in the order store only for the op
being worked on and for ops of its own instrument that came before it. The queue's
search and the swap leave out ops of no instrument, as in phase control.

The ops of one instrument keep their order from phase control to commit, and so do
``UNCROSS`` ops among themselves. An ``UNCROSS`` op may pass ops of other
instruments, which the interface specification allows, because it sends no message
and the messages of other instruments' records, and their interleaving with an
uncross, are free (Ordering). Its commit notice can then come ahead of their
messages and notices. The listeners of commit notices (the scan unit, allocation,
indicative scheduling and the book version) follow each instrument apart, so this
changes nothing for them. Records of the uncrossing instrument stamped at or after
the end are held from the fire on, so none follows its ``UNCROSS`` op. A reject of
such a record for a full hold queue can, and it goes after the ``UNCROSS`` op. The
phase control and book engine checkers assert both orders.

.. list-table::
   :header-rows: 1

   * - Op
     - From
     - Fields used
     - Message at commit
     - Commit notice
   * - ``ADD``
     - ctl
     - record fields, ``PLACE``, ``TICK``, ``CHANNEL``
     - acknowledgement, or a reject with codes 18 to 22
     - no
   * - ``CANCEL``
     - ctl
     - ``INSTR``, ``SESSION``, ``COID``, ``SEQ``, ``CHANNEL``
     - acknowledgement, or reject 19
     - no
   * - ``REJECT``
     - ctl
     - ``REASON``, ``CHANNEL``, ``SEQ``, ``COID``, ``SIDE``, ``OTYPE``,
       ``AUX`` (raw instrument, raw kind)
     - reject
     - no
   * - ``ACK``
     - ctl
     - ``SESSION``, ``SEQ``, ``CHANNEL``, ``KIND``
     - acknowledgement (resync)
     - no
   * - ``UNCROSS``
     - ctl
     - ``INSTR``, ``AUX`` (collar, extension count, maximum, step), ``PRICE``
       (reference)
     - none
     - yes, to unx
   * - ``STATE``
     - ctl
     - ``INSTR``, ``PHASE``, ``FLAGS`` (extension count), ``AUX`` (end time),
       ``AUCTION_KIND`` (byte 24)
     - state
     - yes
   * - ``AUCTION``
     - alc
     - ``INSTR``, ``TICK``, ``VOLUME``, ``PRICE``, ``FLAGS`` (auction result flags,
       ``BW_AUC_BEYOND`` included)
     - auction result
     - yes
   * - ``EXTENSION``
     - alc
     - ``INSTR``, ``AUX`` (new collar, count, breach side, candidate band index in
       ``BW_AUX_CAND_TICK``, beyond flag in ``BW_AUX_BEYOND``), ``PRICE``
     - extension notice
     - yes
   * - ``FILL``
     - alc
     - ``INSTR``, ``SIDE``, ``HANDLE``, ``FILL_QTY``, ``PRICE``, ``FLAGS``
       (``BW_WALK_SIBLING``), ``AUX`` (the order's level: location, band index and
       class in ``BW_AUX_LEVEL_LOC``, ``BW_AUX_LEVEL_TICK`` and ``BW_AUX_LEVEL_IO``,
       read-ahead flag in ``BW_AUX_LEVEL_AHEAD``; zero for an order of a queue)
     - execution report
     - no
   * - ``PURGE``
     - alc
     - ``INSTR``, ``HANDLE``, ``FLAGS`` (``BW_WALK_SIBLING``), ``AUX`` (the order's
       level, as for a ``FILL``)
     - purge cancel (code 0)
     - no
   * - ``MODIFY``
     - ctl
     - record fields, ``PLACE``, ``TICK``, ``CHANNEL``
     - acknowledgement, or a reject with codes 17, 19 or 22
     - no
   * - ``EXPORT``
     - alc
     - ``INSTR``, ``HANDLE``, ``FLAGS`` (``BW_EXPORT_FIRST``, ``BW_EXPORT_EXPIRE``,
       ``BW_WALK_SIBLING``), ``AUX`` (the order's level, as for a ``FILL``, on both
       ops of an iceberg)
     - residual order; with ``BW_EXPORT_FIRST`` the code 0 message of an iceberg
       and no change, with ``BW_EXPORT_EXPIRE`` one purge cancel of code 1 on the
       order's session, otherwise the order's last message; except for the first,
       the order is freed as by a purge
     - no
   * - ``INDICATIVE``
     - ind
     - ``INSTR``, ``PRICE``, ``VOLUME``, ``FLAGS`` (indicative flags), ``AUX``
       (imbalance, version), ``EPOCH``
     - indicative, or none when ``EPOCH`` differs from the instrument's phase epoch
     - no
   * - ``FENCE``
     - alc
     - ``INSTR``
     - none
     - yes
   * - ``DONE``
     - alc
     - ``INSTR``, ``FLAGS`` (``BW_DONE_PURGE``, ``BW_DONE_EXTEND``), ``AUX``
     - none
     - yes

Each op produces at most one message, in commit order, and the commit notice of an
op is sent in the cycle its message is handed to ``bw_egr`` (or would be). The notice
bus (``commit_valid``, ``commit_data``) has no ready, and every listener must take a
notice in any cycle.

A ``FILL`` lowers the order's remaining quantity, its level's quantity (or its
queue's total) and the side's in-band total, and when the order is done it unlinks
it, frees its handle and its order-ID entry, and removes its level and bitmap bit when
the level empties. A partial fill also lowers the displayed quantity to the remaining
quantity when it is larger. A ``PURGE`` does the same for the whole remaining
quantity, and so does an ``EXPORT`` without ``BW_EXPORT_FIRST``.

A ``MODIFY`` keeps the order's handle and order-ID entry. Its lookup runs ahead like
a cancel's, and when its new place is in band it probes the new level as it issues,
after writing back any cached entry of that price. It reads the order, rejects it with
code 19 or 17 from the order's instrument, side and type, and decides whether the
order keeps its place (same limit price, or a market order, and a quantity no higher
than the remaining one). A kept place commits in one cycle: the quantities are
rewritten and the level (from the probe) or queue total and the in-band total drop by
the quantity given up. A move is checked against the probe for code 22 and then
commits in two consecutive cycles. The first unlinks the order from its neighbours,
takes it out of its level or queue and queues the bitmap clear of a level it empties.
The second writes the order's new price, place, level location and quantities and
appends it at the tail of its new level or queue, creating the level and queuing its
bitmap set when needed. A move that returns to the level it left reuses that level,
so the level is neither removed nor created. The store's walker ports are not ready
in the second cycle, so a walker never reads an order half moved.

An ``EXPORT`` reads the order by handle. With ``BW_EXPORT_FIRST`` it only sends the
order's code 0 message. Without it, it sends code 1 when the order is an iceberg
(displayed quantity non-zero and below the remaining quantity) and code 0 otherwise,
and frees the order. An ``INDICATIVE`` compares its ``EPOCH`` with the instrument's
phase epoch at commit and sends its message only when they are equal. An
``INDICATIVE`` with ``BW_IND_SYNC`` in its flags sends nothing: it writes back the
cached entries and waits for the queued writes as a notice op does, and the cycle
after its commit pulses ``ind_sync``, so the tables then hold every op committed
before it.

Book version and phase epoch
----------------------------

``bw_ost`` counts, per instrument, a 32-bit book version (+1 at the commit of every
accepted ``ADD``, ``CANCEL`` and ``MODIFY``, every ``FILL`` and ``PURGE``, and every
``EXPORT`` that frees an order) and an 8-bit phase epoch (+1 at the commit of every
``UNCROSS`` and ``STATE``). Both reset to 0 and wrap.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``ver_instrument``
     - in
     - instrument to read
   * - ``ver_version``, ``ver_epoch``
     - out
     - its version and epoch, one cycle after ``ver_instrument``, counting every op
       committed up to and including that cycle
   * - ``ind_sync``
     - out
     - a sync op committed in the cycle before
   * - ``ind_published``, ``ind_published_instrument``
     - out
     - an indicative message is handed to ``bw_egr`` in this cycle
   * - ``ind_dropped``, ``ind_dropped_instrument``
     - out
     - an ``INDICATIVE`` whose epoch differs commits in this cycle, with no message
   * - ``lvl_change_valid``, ``lvl_change_instrument``, ``lvl_change_side``,
       ``lvl_change_tick``
     - out
     - a level write is accepted by ``bw_lvl`` in this cycle (create, update or
       removal), one a cycle, in write order
   * - ``lvl_change_found``, ``lvl_change_qty``
     - out
     - whether the level existed in the table before this write, and its aggregate
       quantity then (0 when it did not)
   * - ``bmp_change_valid``, ``bmp_change_instrument``, ``bmp_change_side``,
       ``bmp_change_tick``, ``bmp_change_set``
     - out
     - a bitmap write is accepted by ``bw_bmp`` in this cycle; a set found the bit
       clear and a clear found it set

Commit is the cycle in which the sequencer writes the op's changes. Level and totals
entries held in the engine's cache reach the tables when they are written back, so a
level change notice carries the table's content before that write, which is the level
as it stood before the first op whose change the write carries. No op that changes
the book commits in the cycle after a sync op, so a version read in the cycle of
``ind_sync``, or in the cycle after it, matches the tables.

Uncross sequence
----------------

1. ``bw_ctl`` fires the end, sets the phase to uncross and sends ``UNCROSS``.
2. Its commit notice queues a scan job in ``bw_unx``.
3. ``bw_unx`` scans, applies the beyond-band test and hands a decision to ``bw_alc``.
4. The head stage of ``bw_alc`` takes the decision at once, even while another
   instrument's job runs, reads the equilibrium price from the head order when the
   price is neither the reference price nor beyond the band, and sends ``AUCTION``
   (``EXTENSION`` for an extension). It then places the job in the job queue.
5. The sequencer of ``bw_alc`` takes queued jobs in order and sends, by outcome:
   trade, ``FILL`` ops then ``FENCE`` and, on the fence's notice, the export; no
   cross or no trade, the export; extension, ``DONE`` with ``BW_DONE_EXTEND`` and the
   new collar in ``AUX``, and no export. The export is one ``EXPORT`` op per order
   (two for an iceberg, the first with ``BW_EXPORT_FIRST``) in export order, then
   ``FENCE``, then, on that fence's notice, ``DONE`` with no flags.
6. On the ``DONE`` notice ``bw_ctl`` sets the new phase (handed off for a ``DONE``
   without flags), sends ``STATE`` and replays the instrument's hold list, whose
   records are then rejected with ``INSTR_STATE``.

Close sequence
--------------

1. ``bw_ctl`` sets the phase to closing and sends ``STATE`` (closing).
2. Its commit notice queues a purge job in ``bw_alc``. The sequencer starts it once
   no decided uncross waits in the head stage or the job queue, and sends a
   ``PURGE`` per resting order, then ``FENCE``, then, on the fence's notice,
   ``DONE`` with ``BW_DONE_PURGE``.
3. On the ``DONE`` notice ``bw_ctl`` sets closed, sends ``STATE`` (closed) and reports
   the command done.

Decision to allocation
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``dec_valid``, ``dec_ready``
     - handshake, unx to alc
   * - ``dec_instrument``
     - instrument
   * - ``dec_outcome``
     - ``BW_OUT_TRADE``, ``BW_OUT_NO_CROSS``, ``BW_OUT_EXTEND``, ``BW_OUT_NO_TRADE``
   * - ``dec_tick``, ``dec_volume``
     - equilibrium band index and volume (2,047 and S, or 0 and D, beyond the band)
   * - ``dec_use_ref``
     - price is ``dec_ref_price`` (index 1,024)
   * - ``dec_beyond``
     - breach beyond the band; the price is 0 and no order is read for it
   * - ``dec_ref_price``
     - reference price from the job
   * - ``dec_head``
     - head order of a level at ``dec_tick``, whose price is the equilibrium price
       when ``dec_use_ref`` is low
   * - ``dec_aux``
     - ``AUX`` for extension and done ops (new collar, new count, breach side, and
       for an extension the candidate band index and the beyond flag)

Allocation modules
------------------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bw_alc``
     - purge queue, job queue, sequencer, op queue into the engine and its sharing
   * - ``bw_alc_head``
     - decision hand-over, price read, auction or extension op, buy order store
       port sharing
   * - ``bw_alc_walker``
     - one side's walk for allocation, purge and export

The head stage takes a decision when it is idle and the job queue has room. The
job queue holds 16 decided uncrosses in flops. Only the buy walker's order store
port returns the price, so the head stage shares it. It holds the walker's new
reads, waits until the walker's reads in flight have returned (it counts them, and
the port answers in order), issues its read, and takes the next response as the
price. The walker keeps at most one order read in flight, so each decision that
needs a price holds the walker's reads for about twice the order store's read
latency.

From the cycle after the head stage takes a decision until its op is queued, the
running job's ops stay out of the op queue into the engine (two entries), unless
the second ``EXPORT`` op of an iceberg is due, because the two stay back to back.
The queue drains meanwhile, so the auction op finds at most the op that the queue
already presents to the engine ahead of it. A presented op stays until the engine
takes it. A walker op that waits stays in its walker's queue, so none is lost.

Earlier still, from the ``UNCROSS`` notice of any instrument until that
uncross's auction or extension op is queued, the running job issues no walker op
(``FILL``, ``EXPORT`` or ``PURGE``; the second of an iceberg's pair still goes). A
counter of notices not yet answered by a head op keeps the hold for every
uncross that starts before the last one's op is queued. The engine then finishes
the ops it holds while the scan runs, and the auction op finds it idle. Fences and
done ops are not held. The hold lapses while the job queue is full, because the
decision then waits in the scan unit until the running job ends, and holding that
job would stop both. An allocation, export or purge therefore pauses for the scan
of every uncross that starts during it, about
L + 35 cycles each. The sequencer takes a queued job first, and a purge only
when the head stage is idle, no decision is offered and the job queue is empty.
``busy`` stays high while the head stage, the job queue or the purge queue holds
work.

Allocation drives ``uncross_due`` to the engine's arbiter while the notice counter
is not zero and the job queue has room, or while an auction or extension op waits
in the op queue into the engine, counted from its push until the engine takes it.
The flag keeps record ops out of the engine (see Engine ops), so the op that the
queue already presents, and the auction op behind it, go at the next two grants.
It lapses with a full job queue, as the walker hold does.

Scan unit modules
-----------------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bw_unx``
     - uncross job FIFO and parameters, scan port sharing
   * - ``bw_unx_rows``
     - row walk step of both candidate streams: rows to read from the summaries,
       lowest row left and its index
   * - ``bw_unx_cand``
     - uncross candidate stream
   * - ``bw_unx_ind``
     - indicative candidate stream, corrected to the start view
   * - ``bw_unx_view``
     - indicative start view
   * - ``bw_unx_ind_job``
     - indicative job sequence, price read and figures
   * - ``bw_unx_eval``
     - demand, supply, volume and surplus pipeline, with the IO sums and each
       candidate's extra volume
   * - ``bw_unx_pick``
     - choice by the four rules, keeping each point's extra volume
   * - ``bw_unx_beyond``
     - totals D and S and the beyond-band test
   * - ``bw_unx_totals``
     - unconditional side totals and the whole book's imbalance
   * - ``bw_unx_collar``
     - collar check and the widened collar of an extension
   * - ``bw_unx_decide``
     - decision state machine, outcome and the decision's fields
   * - ``bw_unx_extra``
     - V and the remaining imbalance of the chosen candidate

Beyond-band test
----------------

The scan reads both sides' ``bw_agg`` entries once, two cycles into the job, and
``bw_unx_beyond`` turns them into the totals D and S, the market-and-through total of
each side and whether the market, through and outside queues hold orders. Its four
register stages (low halves, high halves, compares by halves, tests) finish at least
ten cycles before the last candidate leaves the sum pipeline, so the test adds no
cycle to the decision. A checker assertion holds the decision stage to a finished
test. At the decision, the winner's volume and the sign of its own surplus
(``bw_unx_pick`` keeps the sign of every candidate it holds) complete the first two
tests:

* high side: non-zero volume, positive surplus, a through buy, and buy market plus
  through total at least S;
* low side: non-zero volume, negative surplus, a through sell, and sell market plus
  through total at least D;
* no supply: S zero, a buy market or through order, and a sell in the outside queue
  (the mirror for no demand).

A breach takes the place of the winner: band index 2,047 or 0, volume S or D, the
breached side widened as for a collar breach, or no trade at the last extension.

Residual export
---------------

The two ``bw_alc_walker`` instances run the export in a third mode next to
allocation and purge. Each reads its side's queue heads from ``bw_agg``, then walks
the market queue, the through queue, the regular levels from the best price (buys
down from 2,047, sells up from 0), the IO levels in the same direction and, once
every level head has been queued, the outside queue. It reads each order's next link, quantity and displayed quantity
(``rsp_disp``) before the order's op is issued, and an order whose displayed
quantity is non-zero and below its quantity becomes two ``EXPORT`` ops, the first
with ``BW_EXPORT_FIRST``, sent back to back. The buy walker's ops all go first, as
in a purge, while the sell walker reads ahead until its op queue is full.

An export or purge walker keeps up to 8 levels that its bitmap search has found ahead
of its level lookups, and up to 8 heads queued or looked up. The loop from a lookup
to the order read takes about 8 cycles and an export of orders alone on their levels
uses a level every 2 cycles, and the levels found ahead cover a slow search, such as
the restart in the IO plane after the regular levels (7 cycles). A walker whose op
queue is full keeps 4 levels found, looked up and queued in all, as an allocation
does, so that the sell walker waiting for the buys does not take the level and bitmap
ports from them. The lookups of a walker that holds 3 or more heads rank below the
engine (see Level table). An exporting walker reads the order store at most every
other cycle, since the engine reads each exported order once more on the same port
and one walker read per message is enough.

After a trade the export starts only on the notice of the allocation's ``FENCE``,
so every fill has committed and its level and bitmap writes have drained before the
first read. Within the export a walker reads an order before the op that frees it,
searches the bitmap only beyond the levels it has already found, and reads each
level's head before any op of that level, so no read meets a write of its own job.
Export ops enter the engine through the uncross input of the op arbiter, where record
ops of other instruments go first and the export runs in bursts of up to eight ops
(see Engine ops).

With every port ready the walkers issue one export message every 2 cycles from deep
levels and from orders alone on their levels, and about three every 4 cycles from
icebergs, whose two messages need one read (the ``bw_alc`` unit test prints 0.501,
0.502 and 0.743 messages per cycle, ``make test-unit-bw_alc``), so the export keeps up
with egress, which takes one message every 2 cycles.

The book engine
===============

``bw_eng`` holds the op arbiter, ``bw_oid``, ``bw_ost``, ``bw_lvl``, ``bw_bmp`` and
``bw_agg``. ``bw_ost`` sequences every op: it probes, decides, and commits. Every check
that can reject an op completes before the op's first write, and ``bw_ost`` gives
the storage units the semantics of ops run one at a time in commit order. Ops may
overlap in the pipeline where they touch different state.

``bw_ost`` holds ``bw_ost_store``, ``bw_ost_cache`` (with ``bw_ost_ahead``) and
``bw_ost_ctrl``. ``bw_ost_ctrl``
holds ``bw_ost_decide`` (with ``bw_ost_front``, ``bw_ost_seq``, ``bw_ost_modify``,
``bw_ost_add`` and ``bw_ost_remove``) and ``bw_ost_apply`` (with ``bw_ost_commit``,
``bw_ost_free``, ``bw_ost_writes``, ``bw_ost_msg``, ``bw_ost_ver`` and ``bw_ost_out``).

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bw_ost``
     - order store, caches and the connections of the control below
   * - ``bw_ost_ctrl``
     - connections of the op intake and decision side to the commit side
   * - ``bw_ost_decide``
     - current op and its decoding, with the op queue, states, modify decisions
       and the entries an op places or removes
   * - ``bw_ost_apply``
     - commit, with the free list, write queues, messages and book version
   * - ``bw_ost_seq``
     - op states, order-ID lookup results, store reads, and the level, totals
       and delete requests of the op
   * - ``bw_ost_modify``
     - modify checks, keep or move decision and modify reject reason
   * - ``bw_ost_commit``
     - commit decision, order store writes, free list and cache updates, level
       and bitmap write pushes, deferred tail link and live order count
   * - ``bw_ost_front``
     - op queue and ``UNCROSS`` slot, next op and its order-ID lookup, parked op,
       order-ID port
   * - ``bw_ost_cache``
     - level and totals caches, victim buffers, probe result, level and totals
       ports, level change notices
   * - ``bw_ost_ahead``
     - level read-ahead entries, their requests and drops
   * - ``bw_ost_store``
     - order RAMs, the buffered previous-link write and the store walker ports
   * - ``bw_ost_free``
     - handle free list
   * - ``bw_ost_add``, ``bw_ost_remove``, ``bw_ost_queue``
     - the entries an op places or removes
   * - ``bw_ost_writes``
     - queued level and bitmap writes
   * - ``bw_ost_msg``, ``bw_ost_out``
     - message image, message queue, commit notices, indicative outcomes
   * - ``bw_ost_ver``
     - book version and phase epoch

The storage units share these rules:

* Engine requests are served in order, and a read sees every write accepted before
  it, on every port of the unit.
* The scan port has priority over the walker ports, which have priority over the
  engine port, except at ``bw_lvl``, where a record op's accesses and, for a walker
  with heads in hand, the order store's other accesses go first (see Level table). A
  port that loses waits with ready low.
* A scan request with ``scan_req_low`` set (an indicative read of ``bw_lvl`` or
  ``bw_bmp``) ranks below the engine instead. It is granted, with ``scan_req_ready``,
  only in a cycle in which no walker and no engine request is valid (in ``bw_bmp`` also
  no fill or write-back is pending), so indicative scans never slow the engine. Its
  answer then comes with the fixed latency of the port. A request with
  ``scan_req_low`` clear is always accepted, so the uncross scan keeps its latencies.
* After reset the unit clears its valid bits and then raises ``init_done``.

Stored entries
--------------

The entry layouts of the order store and the order-ID ways are shared definitions
in ``rtl/bw_defs.vh``, so the units that write them, the proofs and the testbench's
book monitor decode them by the same names. A handle is the RAM address, and every
handle field is ``BW_HANDLE_W`` bits wide at every size.

.. list-table::
   :header-rows: 1

   * - RAM
     - Entry
     - Fields, from bit 0 up
   * - order static fields (``u_static``)
     - ``BW_ORD_STATIC_W``
     - ``BW_ORD_PRICE``, ``BW_ORD_TICK``, ``BW_ORD_PLACE``, ``BW_ORD_OTYPE``,
       ``BW_ORD_SIDE``, ``BW_ORD_INSTR``, ``BW_ORD_COID``, ``BW_ORD_SESSION``
   * - order quantities (``u_qty``)
     - ``BW_ORD_QTY_W``
     - ``BW_ORD_REMAINING``, ``BW_ORD_DISPLAYED``
   * - next and previous links (``u_next``, ``u_prev``)
     - ``BW_ORD_LINK_W``
     - ``BW_ORD_LINK_HANDLE``, ``BW_ORD_LINK_VALID``
   * - level location (``u_lloc``)
     - ``BW_LVL_LOC_W``
     - the ``BW_LVL_LOC_*`` fields of an in-band order's level, zero for an order in a
       special queue, whose place field names the queue
   * - order-ID location (``u_oloc``)
     - ``BW_OID_LOC_W``
     - the ``BW_OID_LOC_*`` fields of the order's key
   * - order-ID way (``g_way[k]``, table k / 4, way k % 4)
     - ``BW_OID_ENTRY_W``
     - ``BW_OID_HANDLE``, ``BW_OID_COID``, ``BW_OID_SESSION``, ``BW_OID_VALID``

A link with its valid bit clear ends the queue at that side. The order store keeps
no valid bit of its own: a handle is live while the order-ID table holds a key that
maps to it.

Order-ID table, ``bw_oid``
--------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``req_valid``, ``req_ready``
     - in, out
     - request handshake
   * - ``req_cmd``
     - in
     - ``BW_OIDREQ_LOOKUP``, ``INSERT``, ``DELETE``, ``RELEASE``
   * - ``req_session``, ``req_coid``
     - in
     - key, for lookup and insert
   * - ``req_handle``
     - in
     - order handle, for insert
   * - ``req_location``
     - in
     - entry to clear, for delete
   * - ``req_reserve``
     - in
     - lookup for an add
   * - ``rsp_valid``, ``rsp_found``, ``rsp_handle``, ``rsp_location``
     - out
     - one response per lookup, in order
   * - ``rsp_full``
     - out
     - lookup with reserve, key absent, and no room: both buckets full and no free
       stash entry
   * - ``loc_valid``, ``loc_ready``, ``loc_handle``, ``loc_location``
     - out, in, out, out
     - an entry was written at a location (the inserted key, then each moved key)
   * - ``stash_used``
     - out
     - stash entries in use
   * - ``init_done``
     - out
     - valid bits cleared

Only lookups are answered, in order, 4 cycles after they are accepted (later when
held behind a chain). A lookup with reserve that returns absent and not full owes an
``INSERT`` or ``RELEASE`` for that key, sent no earlier than the response, and
``bw_ost`` sends no other lookup until it has sent one. Deletes may come at any time.
An insert keeps ``req_ready`` low until its displacement chain has ended. The eviction
bound counts the new key's own eviction as the first. Location notices come in write
order: the inserted key, then each moved key.

Level table, ``bw_lvl``
-----------------------

Engine port: ``eng_req_valid``, ``eng_req_wanted``, ``eng_req_urgent``,
``eng_req_ready``, ``eng_req_cmd``
(``BW_LVLREQ_PROBE``, ``WRITE``, ``READ``), ``eng_req_instrument``, ``eng_req_tick``,
``eng_req_location``, ``eng_req_entry``, ``eng_req_create``, ``eng_req_price``. A
probe returns every level at (instrument, tick) in ``eng_rsp_buy_found``,
``eng_rsp_buy_location``, ``eng_rsp_buy_entry``, the same for sell, and the same
again for the IO levels (``eng_rsp_buy_io_found`` and so on). It also returns in
``eng_rsp_free_valid`` and ``eng_rsp_free_location`` the slot a new level of that
price would take, and in ``eng_rsp_room`` whether fewer than ``NUM_LEVELS`` price
levels are live. A read returns ``eng_rsp_read_entry`` of ``eng_req_location``, and
when ``eng_req_instrument`` and ``eng_req_tick`` are the key of the level at that
location it also returns every level of that price as a probe does, in the same
access. A write stores ``eng_req_entry`` at ``eng_req_location``; ``eng_req_create``
marks the write that makes a new level, an entry with its valid bit clear removes
one, and ``eng_req_price`` says that the write also creates or removes the price
level. Responses come with ``eng_rsp_valid``, in order.

Scan port: ``scan_req_valid``, ``scan_req_low``, ``scan_req_ready``,
``scan_req_instrument``, ``scan_req_tick``, accepted at once unless ``scan_req_low``
is set. Exactly 3 cycles after acceptance ``scan_rsp_valid`` comes with
``scan_rsp_buy_found``, ``scan_rsp_buy_qty``, ``scan_rsp_buy_head``, the same for
sell, and ``scan_rsp_buy_io_found``, ``scan_rsp_buy_io_qty`` and the same for sell.

Walker ports ``walk_buy_*`` and ``walk_sell_*``: ``req_valid``, ``req_low``,
``req_ready``, ``req_instrument``, ``req_side``, ``req_tick``, ``req_io``; then ``rsp_valid``,
``rsp_found``, ``rsp_location``, ``rsp_entry`` of the level of the class asked for,
and ``rsp_sibling``, set when the other class's level at that tick is live.

Outputs ``levels_live``, ``stash_used``, ``init_done``. Probes, reads and walker
lookups answer 3 cycles after acceptance. ``levels_live`` counts price levels: it rises
on a write with create and price and falls on a write with price that clears the valid
bit, so the engine never clears an entry twice.

Every lookup reads all eight ways, so the unit grants one access per cycle, in this
order:

1. the scan, with ``scan_req_low`` clear;
2. the engine, while ``eng_req_urgent`` is set;
3. a walker with ``req_low`` clear;
4. the engine, while ``eng_req_wanted`` is set;
5. a walker with ``req_low`` set;
6. the engine;
7. the scan, with ``scan_req_low`` set.

Two walkers of one rank take turns. A walker sets ``req_low`` from a register while it
holds 3 or more heads queued or looked up, so a lookup that it can spare gives way to
the order store's queued writes, reads, reads ahead and write-backs. The engine's two
flags also come from registers, in ``bw_ost_cache``. ``eng_req_wanted`` is set in the
cycle after a refused request, a write pushed into the level write queue or a second
write waiting there, a pending write-back, read or probe, a read ahead still to send,
and the order read of a record op, whose level read may follow. ``eng_req_urgent`` is set with it while a record op (add, cancel or modify) is in
the order store's sequencer, because an end waits for the records stamped below it,
and the export rate is owed only while no records of other instruments compete. The
walkers' ready therefore never waits on the order store's request logic. An engine
request that the flags did not announce, such as an op's first read or probe, waits a
cycle behind a walker, and a flag whose request has gone leaves the table idle for that
cycle. Outside a scan and a record op's accesses, a walker with ``req_low`` clear is
granted within 2 cycles, and the engine within 2 cycles while no such walker asks. The
unit's bound checker asserts both bounds.

Bitmap, ``bw_bmp``
------------------

A row of the bitmap RAM holds the four plane words of one instrument and 64 band
indices, ``BW_BMP_ROW_DATA_W`` (256) bits with plane ``p = 2 * class + side`` in bits
``64 p + 63`` to ``64 p``: the regular buy and sell words, then the IO buy and sell
words. Each instrument keeps a 32-bit summary per plane in flops. A summary bit also
marks its word as valid, because the RAM is never cleared: every read masks a word
whose summary bit is clear, so a reset alone initializes the unit.

Engine port: ``eng_req_valid``, ``eng_req_ready``, ``eng_req_set`` (set or clear),
``eng_req_instrument``, ``eng_req_side``, ``eng_req_io``, ``eng_req_tick``. Writes
only. A change sets or clears one bit of the plane that ``eng_req_io`` and
``eng_req_side`` select, in a row the unit keeps in a register. The row is read once
when the engine first changes it (unless every plane of it is empty). When the engine
moves to another row, the kept row is written back only if a plane that the engine
changed still holds a set bit. A changed plane left empty needs no write, because its
summary bit is clear and every read masks it.

A clear that empties its plane word costs no RAM access either when the unit already
knows the word. The unit keeps the last 32 plane words that each walker read with
exactly one set bit (instrument, row, plane and bit index), and forgets a word at every
engine change to it. A clear of that bit, in a row that is not kept in the register, only
clears the summary bit and leaves the kept row alone. This is what lets the export
remove levels alone in their rows at one level every 2 cycles: the walker's read is
then the only RAM access per level.

Summary port: ``scan_sum_instrument`` in, then one cycle later ``scan_sum_buy``,
``scan_sum_sell``, ``scan_sum_buy_io`` and ``scan_sum_sell_io`` (32 bits each, bit
``r`` set when row ``r`` of that plane has a set bit).

Scan port: ``scan_req_valid``, ``scan_req_low``, ``scan_req_ready``,
``scan_req_instrument``, ``scan_req_row``, accepted at once unless ``scan_req_low`` is
set. Exactly 2 cycles after acceptance ``scan_rsp_valid`` comes with
``scan_rsp_buy_word``, ``scan_rsp_sell_word``, ``scan_rsp_buy_io_word`` and
``scan_rsp_sell_io_word`` (bit ``k`` is band index ``64 * row + k``). The scan forms
the union of the four words and of the four summaries itself.

Walker ports ``walk_buy_*`` and ``walk_sell_*``: ``req_valid``, ``req_ready``,
``req_instrument``, ``req_side``, ``req_io``, ``req_tick``, ``req_down``; then
``rsp_valid``, ``rsp_found``, ``rsp_tick``: the set bit of the selected plane nearest
``req_tick``, inclusive, towards lower indices when ``req_down`` is set and higher ones
otherwise. A search reads only its own plane's summary and word, so band indices with
bits in other planes alone cost it nothing, and a search never takes more than two row
reads of its own. Each walker port keeps the row word of its last search and applies to
it every engine change granted for that plane and row, so a search that starts in that
row answers in 2 cycles (5 when it continues into a later row) without a RAM read.
Otherwise a search answers in 4 cycles when the bit is in its start row and 7 when it
is not, plus any cycles the scan holds the RAM.

A search that continues from the tick last found (``req_tick`` one past ``rsp_tick``
in the same instrument, plane and direction) is the walkers' usual request, and takes a
faster path. The port reads the next non-empty row of the summary ahead into a second
word, once per row, and keeps that word current in the same way. The read is decided
one cycle before it is issued, from the row held or, when the search is about to take
over the row read ahead, from the row beyond that one. A continued search answers in
the next cycle from the held row or the row read ahead, and in 2 or 3 cycles while the
row read ahead is still on its way, since its data can answer in the cycle it arrives.
A row read ahead counts only while the summary still names it as the next row, and the
fast path waits a cycle while a fill of the walker's own plane has yet to reach the
summary. With the RAM free, continued searches therefore find one level every 2
cycles or faster at any spacing of levels, and one every cycle within a row. A read
ahead takes the RAM like any walker read, so it holds the engine off for that cycle.

While a search runs, an engine change to its own plane at or beyond its start index
waits, and a change to any other plane goes ahead. A change offered in the same cycle
as a new search also goes ahead when it lies in another instrument or plane, or behind
the search's start tick, because it cannot alter the answer. A search does not see a
clear that the engine has not yet had accepted, which is why a walker never searches a
level that its own ops may still empty.

Output ``init_done``.

At full size the bitmap RAM is 4,096 rows of 256 bits, which the macro tiling builds
from 14 macros of 2,048 words by 39 bits (two rows of seven), where the 128-bit row of
release 1.0 took 8. At the layout size it is 512 rows, one row of seven such macros
(4 before).

Queues and totals, ``bw_agg``
-----------------------------

One ``BW_AGG_ENTRY_W``-bit entry per instrument and side: market, through and outside
queues (head, tail, count, total), the in-band total of the regular levels and the
total of the IO levels. Engine port:
``eng_req_valid``, ``eng_req_ready``, ``eng_req_write``, ``eng_req_instrument``,
``eng_req_side``, ``eng_req_entry``; reads answer on ``eng_rsp_valid`` with
``eng_rsp_entry``. Scan port: ``scan_req_valid``, ``scan_req_instrument``, always
accepted; exactly 2 cycles later ``scan_rsp_valid`` with ``scan_rsp_buy_entry`` and
``scan_rsp_sell_entry``, whose queue counts and totals and in-band totals the scan
uses. Walker ports ``walk_buy_*`` and ``walk_sell_*``:
``req_valid``, ``req_ready``, ``req_instrument``, ``req_side``; then ``rsp_valid``,
``rsp_entry``. Output ``init_done``.

Order store walker ports, ``bw_ost``
------------------------------------

``walk_buy_*`` and ``walk_sell_*``: ``req_valid``, ``req_ready``, ``req_handle``; then
``rsp_valid``, ``rsp_next_valid``, ``rsp_next``, ``rsp_qty`` (remaining quantity),
``rsp_disp`` (displayed quantity), ``rsp_price``, ``rsp_class``.

Engine ports at ``bw_eng``
--------------------------

``bw_eng`` passes each storage unit's scan and walker ports out under the unit's name
(``lvl_scan_req_valid``, ``bmp_walk_buy_rsp_tick``, ``ost_walk_sell_req_handle`` and
so on). Its other ports are ``s_rec_*``, ``s_unx_*`` and ``s_ind_*`` (ops from ctl,
alc and ind, the last at the lowest priority of the arbiter),
``m_msg_*`` (messages to egr), ``commit_valid`` and ``commit_data``, ``init_done``,
``orders_live``, ``levels_live``, ``oid_stash_used`` and ``lvl_stash_used``, and the
version, indicative and level change signals of the book engine section.

Egress and registers
====================

``bw_egr`` takes ``BW_MSG_W``-bit message images with the channel sequence field
zero, fills it, and sends two beats. It pulses ``reject_valid`` with
``reject_reason`` for each reject it sends, which ``bw_csr`` counts. ``bw_csr`` drives
the ``cfg_*`` staging wires (``cfg_random_window``, ``cfg_random_seed`` and
``cfg_ind_interval`` among them), issues commands, reads ``bw_ctl``'s phase through
``phase_select``, ``phase_value`` and ``phase_ext_count``, and takes
``cmd_done_valid``, ``cmd_done_instrument`` and ``cmd_done_result`` from ``bw_ctl``.
It counts ``ind_published_pulse`` and ``ind_abandoned_pulse`` from the indicative unit
in ``IND_PUBLISHED`` and ``IND_ABANDONED``.

Every APB output of ``bw_csr`` and the ``irq`` pin come straight from registers. In
the setup phase ``bw_csr`` decodes ``s_apb_paddr`` from the port, selects the read
image and works out ``pslverr``, and it loads the response at the end of that cycle,
so the access phase completes without a wait state. The same cycle keeps the word
address and the write image (the current value merged with ``pwdata`` by ``pstrb``,
or only the bits to clear for ``IRQ_RAW``), and the write lands from those registers
at the edge that completes the transfer. A ``CMD`` write goes to ``bw_csr_cmd``,
which waits one cycle, or until the reciprocal check of a ``CONFIGURE`` is done,
decides the refusal from its own registers and then raises the response. The
command is issued at the completing edge with that cycle's frame count.

.. list-table::
   :header-rows: 1

   * - Register
     - Loaded
     - Holds
   * - ``pready_reg``, ``pslverr_reg``, ``prdata_reg``
     - every cycle
     - the response decided in the previous cycle, and zero otherwise
   * - ``commit_word_reg``, ``commit_image_reg``
     - at a request other than a ``CMD`` write
     - the word address and the image the write will land
   * - ``commit_reg``
     - every cycle
     - a write decided without an error, which lands if the transfer completes
   * - ``waiting_reg``, ``answered_reg``, ``refused_reg`` (``bw_csr_cmd``)
     - every cycle
     - a ``CMD`` write waiting, and the answer it was given
   * - ``irq_reg``
     - every cycle
     - the OR of the next ``IRQ_RAW`` and ``IRQ_ENABLE`` bits, so the pin moves in
       the same cycle as ``IRQ_STATUS``

An access phase with no response due and no command waiting has lost its setup
phase to a reset. ``bw_csr`` decides it in place, so the master is answered one
cycle later instead of waiting forever. ``bw_ctl`` returns the phase through a
register, so ``phase_select`` shows a written selection during its write's
completing cycle already, and a ``PHASE`` read decided in the next cycle sees the new
instrument. The read path starts at the address port, with the 600 ps input
budget, and ends at ``prdata_reg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bw_csr``
     - APB4 decode, read image, access classes, response and write registers,
       plain registers, indicative counts, interrupts
   * - ``bw_csr_cmd``
     - ``CMD`` and ``CMD_STATUS``, the wait of a ``CMD`` write, configure checks,
       command FIFO, commands in flight per instrument
   * - ``bw_csr_recip_check``
     - reciprocal check of the staged tiers and lot size for ``CONFIGURE``
   * - ``bw_csr_stage``
     - staging registers and the tier table behind the ``cfg_*`` wires
   * - ``bw_csr_counters``
     - reject counters per reason

Indicative publication
======================

``bw_ind`` chooses which instrument to scan and publishes the figures, and
``bw_unx`` runs the scan. They share the one scan unit with the uncross, which
always comes first.

Scheduling, ``bw_ind``
----------------------

``bw_ind`` keeps one bit per instrument in flops for each of: not scanned since it
entered the phase (``fresh``), book changed since the start of its last finished scan
(``changed``), minimum interval passed (``time_ok``), last figures known, published
since reset, interval configured and scanned since reset. An instrument is due when
``instr_open & (changed | fresh) & time_ok``. A priority encoder takes the lowest due
instrument at or above a rotating pointer, else the lowest due one, and the pointer
moves past each instrument that starts a job. The pointer starts at instrument 0
after reset.

``changed`` and ``time_ok`` are kept by a sweep that visits one instrument per cycle:
it reads the instrument's book version on the ``ver_*`` port and, from its own tables,
the version at the start of its last finished scan, its last publication time and its
interval. Four stages later it writes both bits, unless a scan finish, a publication
or a configure of that instrument came in between, which then decides. A publication
clears ``time_ok`` and a configure clears it until the sweep has compared the new
interval. The sweep pauses from a job's acceptance until its scan starts, since the
port then reads the job's instrument. A state notice of call or extension for an
instrument that was outside those phases sets ``fresh`` and forgets the last figures.
A state notice that repeats the phase, as a random end's draw does, enters nothing,
and an uncross notice or a state notice of any other phase leaves the phase.

.. list-table::
   :header-rows: 1

   * - Table
     - Contents
     - Wrapper
   * - scanned version
     - 32 bits per instrument, written at a finished scan
     - ``bw_ram_1r1w``
   * - publication time
     - 64 bits, written with ``time_of_day`` in the cycle of ``ind_published``
     - ``bw_ram_1r1w``
   * - interval
     - 32 bits, written by ``ind_cfg_valid``
     - ``bw_ram_1r1w``
   * - reference price
     - 64 bits, written by ``ind_ref_valid`` when phase control writes its own copy
     - ``bw_ram_1r1w``
   * - last figures
     - price, volume, imbalance and flags, 164 bits
     - ``bw_ram_sp``

Indicative sequence
-------------------

1. ``bw_ind`` offers the chosen instrument on ``job_valid``. ``bw_unx`` takes it
   (``job_ready``) only when idle, with no uncross job waiting and no flush running.
2. ``bw_ind`` sends a sync op through the arbiter's lowest-priority input and holds
   the version port on the job's instrument. The engine runs the op as a notice op
   (it writes back its caches and drains its write queues), sends no message, and
   pulses ``ind_sync`` in the cycle after its commit. No table write is accepted in
   the commit cycle, so in the pulse cycle the level, bitmap and totals tables hold
   exactly the book at the version ``ver_version`` then reports.
3. In the pulse cycle ``bw_unx`` reads the totals at scan priority, reads the bitmap
   summary and clears its start view, and ``bw_ind`` takes the version and
   epoch. Records keep flowing while the job waits for its sync point.
4. The indicative stream reads each non-empty row and then each band index with a bit
   set, at low priority, and feeds the shared demand and supply pipeline and choice.
   Rows and levels are corrected to the start view (see below). A band index that ends
   up with no level on either side is not a candidate, except 1,024.
5. For an equilibrium at another index than 1,024 and inside the band, ``bw_unx``
   asks (``sync_req``) for a second sync op, reads that level again at scan priority
   in its pulse cycle, and asks the order store's sell walker port (through
   ``bw_ind_port``, which gives allocation the port first) for the price of its head
   order, while ``bw_ind`` holds the version port on the instrument (``ver_keep``).
   The price is kept only when the instrument's version is the same when the price
   returns as at the re-read: no order of the instrument was freed, so the head's
   handle could not have been reused. Otherwise the read is repeated at a new sync
   point, up to 8 times, and then the job is abandoned.
6. ``bw_unx`` hands ``bw_ind`` the figures, or an abandon. ``bw_ind`` stores the
   start version, puts in the reference price where the flags say so, compares with
   the last figures and, when they differ or are not known, sends the ``INDICATIVE``
   op. On ``ind_published`` it stores the figures and ``time_of_day`` and closes the
   interval. On ``ind_dropped`` it keeps nothing and marks the instrument for a new
   scan, which finds it due again if it is still in call or extension (a random end's
   draw moves the epoch without leaving the phase).

A job is abandoned when an uncross job arrives or its notice is on the bus, when an
uncross or state notice of its instrument arrives, when the re-read finds the level
gone, or when the price read is disturbed 8 times. The decision logic flushes for 12
cycles after an abandon: its tokens are kept from the choice and a stale done pulse
cannot end an uncross scan. An uncross can still start in the cycle after the
abandon, because the accumulators are cleared at its start after the last stale
token has passed them, so preemption adds no cycle to the trigger budget.

The top-level test ``latency_ind`` (``make test-top``, layout size) sees the auction
result's first beat 498 cycles after an end that meets a running indicative scan of
the same instrument with L = 450 (budget 514), and 698 cycles with L = 650 and four
other instruments busy (budget 714). On release 1.2, ``tready_ind`` sees ingress
``tready`` low on 0.000% of the cycles of a 200,000-record run with indicatives due
every 2,000 ns, at the layout size (11,474 published,
``make top-tready_ind-layout-1``) and at full size (12,326 published,
``make top-tready_ind-full-1``), the same as without them.

Start view
----------

``bw_unx_view`` keeps the book of the scanned instrument as it stood at the scan's
start, for every band index of both sides, so it never fills. A smaller buffer with
an overflow rule would starve a busy book. Worked out by hand, a scan of a book with
1,000 levels a side takes about 2,100 cycles, in which a full-rate feed brings about
260 records. Spread over the levels, and with a modify that changes the price
touching two of them, these change about 130 to 150 distinct levels that the scan
has not read yet, since on average half of the book lies ahead of the scan. Any
scan that waits longer for the level port meets more.

.. list-table::
   :header-rows: 1

   * - Store
     - Contents
     - Written
   * - old levels
     - four ``bw_ram_1r1w`` of 2,048 x 49 bits, one per bitmap plane (regular and
       IO, buy and sell), old presence and quantity by band index
     - at the first change of a level above the last band index read
   * - level marks
     - 4 x 2,048 flops, kept as 128 rows of 64
     - with the old level
   * - bit marks and old bits
     - 8 x 2,048 flops
     - at the first bitmap write of an index in a row not yet read
   * - clear
     - every mark, in one cycle
     - in the sync pulse cycle that starts the scan

Each change is tested against the last band index or row read in its own cycle and
staged for one cycle, so that the mark lookup starts from a register, and it lands in
the view in the next cycle. Changes of other instruments, and changes at or below the
last band index or row read, save nothing. A row read by the scan is corrected when
it returns, two cycles after its grant: bits with a mark take their old value. A
level read looks the view up two cycles after its grant, reading the RAM and the
marks together, so the answer is aligned with the level table's response. A change
of that band index is taken at the latest in the grant cycle (in practice a cycle
earlier, since a level write holds the level port), so it has landed by then.

The top-level test ``ind_busy`` (``make test-top``, full size) feeds one instrument
with 1,020 levels a side its own records at full rate, adds, cancels and modifies
over all its levels, with ``IND_INTERVAL`` 0. It publishes 78 indicatives in
240,024 cycles, 6 or 7 in every window of 20,000 cycles, with no scan abandoned,
one every 3,044 cycles on average.

Auction kinds and auction-only orders
=====================================

This section fixes the boundaries between units for the auction kinds and the CO and
IO orders of the interface specification. Every unit keeps its other contracts. The
class of an order travels with it from ``bw_ing`` to the order store, the kind stays
in ``bw_ctl``, and IO quantities stay apart from regular ones in every table and sum.

Shared fields
-------------

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Bits
     - Meaning
   * - record
     - ``BW_REC_CLASS``
     - 55:48
     - order class of an add or modify (byte 6); byte 7 stays reserved
       (``BW_REC_RSVD7``)
   * - token
     - ``BW_TOK_CLASS``
     - 362:361
     - order class of an add or modify that passed code 9, otherwise 0
   * - op
     - ``BW_OP_CLASS``
     - 449:448
     - order class of an ``ADD`` or ``MODIFY``
   * - op
     - ``BW_OP_AUCTION_KIND``
     - 451:450
     - the instrument's kind in a ``STATE`` op
   * - op flags
     - ``BW_EXPORT_EXPIRE``
     - 1
     - an ``EXPORT`` of a CO or IO order: one expiry message, and the order is freed
   * - op flags
     - ``BW_WALK_SIBLING``
     - 2
     - a ``FILL``, ``PURGE`` or ``EXPORT`` whose order's level has a level of the
       other class at its instrument, side and tick when the op commits
   * - order static fields
     - ``BW_ORD_CLASS``
     - 2 bits above ``BW_ORD_SESSION``
     - order class, written by ``ADD``, kept by ``MODIFY``
   * - level entry
     - ``BW_LVL_IO``
     - 114
     - level class, part of the key: 0 regular (also CO orders), 1 IO
   * - totals entry
     - ``BW_AGG_IO``
     - 377:330
     - in-band IO total of the side; ``BW_AGG_INBAND`` holds no IO quantity
   * - bitmap row
     - plane ``p``
     - ``64 p + 63 : 64 p``
     - ``p = 2 * class + side``: buy and sell regular words where they are today,
       buy and sell IO words above them (``BW_BMP_PLANE_*``)
   * - state message
     - ``BW_MSG_STATE_KIND``
     - 199:192
     - auction kind (byte 24)

The entries that gain a field grow with it: a level entry to 115 bits, a totals
entry to 378, a static order word by 2 bits and a bitmap row to 256 bits
(``BW_BMP_ROW_DATA_W``).

Record path and phase control
-----------------------------

``bw_ing`` checks byte 6 with the other fields of code 9 (a class above IO, an IO
market order, and a non-zero byte 6 in a cancel or resync) and writes the class
into the token. ``bw_prc`` already places every limit add and modify, and its
``PLACE`` is what the IO placement check reads. The hold queue stores whole tokens,
so a held record keeps its class and place until it is replayed.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``cfg_auction_kind``
     - csr
     - ctl
     - staged ``AUCTION_KIND``, stable while a command is in flight
   * - ``phase_kind``
     - ctl
     - csr
     - kind of the ``phase_select`` instrument, beside ``phase_value``

``bw_csr`` refuses the ``CMD`` write of an ``OPEN`` while the staged kind is 3.
``bw_ctl`` keeps each instrument's kind in flops and writes it when an ``OPEN``
completes without a fault. The execute stage makes the class checks for a record
that is not held and for a replayed one, after the phase and hold decisions, from
the token's class and place and the instrument's kind, and sends a refused record
as a ``REJECT`` op with reason 23, 24 or 25. An accepted add or modify carries the
class in ``BW_OP_CLASS``, and every ``STATE`` op carries the instrument's kind,
which ``bw_ost`` writes into byte 24 of the state message.

``bw_ing`` writes the class of an add or modify whose fields pass code 9 also when a
sequence check then rejects it, because a reject never reads it. Every other token
carries class 0, a cancel among them, so the class checks never refuse a cancel.

``bw_ctl_phase`` keeps the kind beside the phase, 0 (opening) after reset, and
registers the selected instrument's kind for ``PHASE`` with the phase and the
extension count. The ``STATE`` op of an ``OPEN`` carries the staged kind it writes.
Every other ``STATE`` op carries the kind the instrument keeps: those of a draw, an
extension, a hand-off, a ``CLOSE`` and the closed state after its purge. An
``OPEN`` that completes with bad state or bad configuration writes nothing.

The class checks sit in ``bw_ctl_exec`` behind every other decision for a record: a
reject from upstream, a kind that is not a book kind, the wait for a draw, the hold
list and ``HOLD_FULL``, ``INSTR_STATE``, and the fire of an end that the record's
stamp has reached. Such a record fires the end, is held at its next look and meets
the class checks when it is replayed. A replayed ``OPEN`` writes the kind at the
execute stage, and the select stage picks nothing behind a command there, so the
record replayed after it is checked against the new kind. The checks read the
kind from the same flops and through the same instrument select as the phase, so
they add no stage to the record path.

``bw_csr_stage`` holds ``AUCTION_KIND`` with the other staging registers, so a
write to it is refused while a command is in flight. ``bw_csr_cmd`` refuses an
``OPEN`` with kind 3 from its own registers when it answers the ``CMD`` write, like
its other refusals, and ``bw_csr_counters`` keeps the counters of reasons 1 to 25.

Book engine
-----------

``bw_ost`` stores the class at an ``ADD`` and rejects a ``MODIFY`` with code 17
when ``BW_OP_CLASS`` differs from the stored class, beside the side and type
compare. An IO order goes to the IO level of its tick and side, its quantity to
``BW_AGG_IO``, and its bit to the IO plane of its side.

``levels_live`` of ``bw_lvl`` counts price levels. Every level write that creates
an entry or clears one says in ``eng_req_price`` whether it also creates or
removes the price level, that is, whether the other class's level of the same
instrument, side and tick is absent. An add or modify learns this for the level it
creates from its probe, which follows the write-back of every cached level of its
price and the queued writes, so it sees the committed book. An op that reads the
level it may empty sends the level's key with the read, which finds the other
class's level in the same access; the cached level it replaces takes precedence
when it is that other level with a change the table has not yet seen. Each cached
level keeps that answer, and every queued write of a level of the other class at its
price (a creation, an update or a removal) updates it, so a cancel or fill that hits
the cache needs no access at all. A removal held in the cache keeps the price flag
it had at its commit for its write-back. A fill, purge or export that removes a
level without reading it (the only order of an uncached level) takes the flag from
``BW_WALK_SIBLING``; the book engine checker asserts that a walker's flag agrees
with the engine's own answer wherever the engine holds the level.

``LEVELS_LIVE`` is the table's count corrected by the creations and removals the
engine still holds in its cache and write queue, and by a write the table took in
the cycle before, whose count lands one cycle later, so the register is exact in
every cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Change
   * - ``bw_lvl``
     - engine
     - a probe also returns ``eng_rsp_buy_io_found``, ``eng_rsp_buy_io_location``,
       ``eng_rsp_buy_io_entry`` and the same for sell; ``eng_rsp_free_valid`` means
       a free entry exists, and ``eng_rsp_room`` that fewer than ``NUM_LEVELS``
       price levels are live; a write carries ``eng_req_price``
   * - ``bw_lvl``
     - scan
     - the response also carries ``scan_rsp_buy_io_found``,
       ``scan_rsp_buy_io_qty`` and the same for sell, in the same cycle
   * - ``bw_lvl``
     - walkers
     - ``req_io`` selects the level class; the response also carries
       ``rsp_sibling``, set when the other class's level at that tick is live
   * - ``bw_bmp``
     - engine
     - ``eng_req_io`` selects the plane with ``eng_req_side``
   * - ``bw_bmp``
     - summary
     - ``scan_sum_buy_io`` and ``scan_sum_sell_io`` beside the regular summaries
   * - ``bw_bmp``
     - scan
     - ``scan_rsp_buy_io_word`` and ``scan_rsp_sell_io_word`` beside the regular
       words, in the same cycle
   * - ``bw_bmp``
     - walkers
     - ``req_io`` selects the plane; a search never looks at the other plane
   * - ``bw_agg``
     - scan
     - the entries it returns hold ``BW_AGG_IO``
   * - ``bw_ost``
     - walkers
     - the response also carries ``rsp_class``
   * - ``bw_ost``
     - changes
     - ``lvl_change_io`` and ``bmp_change_io`` beside the level and bitmap change
       notices

Scan and decision
-----------------

``bw_unx`` walks the union of the four planes and reads the regular and IO
quantities of each tick in its one level probe, so L counts every tick with a level
of either class. A tick is a candidate only when the probe finds a regular level on
either side, or it is 1,024, and the indicative stream applies the same rule after
its start-view correction. Beside the regular sums the scan keeps the running IO
sums, starting from the IO totals it reads with the other totals. The start view
saves IO presence and quantity with the regular ones.

The compare with the surplus is made before the choice, so the decision keeps the
latency of release 1.0. The last stage of ``bw_unx_eval`` caps the IO sum opposite
each candidate's surplus by the surplus (IO supply for a buy surplus, IO demand for
a sell surplus, nothing for a zero surplus). ``bw_unx_pick`` keeps that extra
volume at its four points, which hold every point that can still win (both ends of
the tied range, the highest tied candidate below 1,024 and the lowest at or above
it, which is 1,024 itself when the tie spans it). With it the pick keeps the low
halves of v0 plus the extra volume and of the surplus minus it. ``bw_unx_extra``
adds the high halves in the cycle that release 1.0 spent in its decide state, and
zeroes the extra volume for a book with no cross or a breach beyond the band.
``dec_io_side`` is the sell side for a buy surplus and the buy side otherwise, and
``dec_extra`` is 0 for every outcome other than a trade. The bound checker holds
the IO sums of a finished scan to the IO totals read at its start, and the extra
volume to at most the surplus.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``dec_volume``
     - unx
     - alc
     - V, which the head stage publishes in the ``AUCTION`` op
   * - ``dec_extra``
     - unx
     - alc
     - extra volume, 48 bits, 0 unless the result trades
   * - ``dec_io_side``
     - unx
     - alc
     - side of the IO pass, opposite the surplus
   * - ``ind_res_volume``, ``ind_res_imbalance``
     - unx
     - ind
     - V and the remaining imbalance, with the side flag of the remaining
       imbalance

Allocation and hand-off
-----------------------

Each ``bw_alc_walker`` searches the plane of the pass it runs. The surplus side's
walker fills V from its regular pass. The other walker fills ``dec_volume`` minus
``dec_extra`` from its regular pass and then, when ``dec_extra`` is not zero, runs
the IO pass over the IO plane from the best price towards the equilibrium. It may
search the IO plane and read the first IO orders before the regular pass ends, so
the switch costs at most 8 cycles, and its IO fill ops follow its regular ones.

The head stage carries ``dec_extra`` and ``dec_io_side`` into the job queue beside
V, which widens each of its 16 entries by 49 bits. At its start the walker opposite
the surplus takes V minus the extra volume as its remaining volume and keeps the
extra volume aside. The surplus walker gets no extra volume and never searches its
IO plane. The regular and CO orders of the side opposite the surplus total exactly
v0, so the order that brings the remaining volume to zero is the last of them. In
the same cycle the walker loads the extra volume as the remaining volume, and only
the order that covers it stops the walk. The hand-over reuses the one subtract of
the remaining volume, so it adds no cycle to an order.

The level finder turns to the IO plane as soon as its last regular search answers,
issuing the first IO search straight from that response, with the same bound. The
IO levels and their head orders then queue behind the regular ones in the walker's
own FIFOs, whose entries carry the level's class, and the order store reads them
while the last regular orders are still being filled. The ``bw_alc`` unit test
(``make test-unit-bw_alc``) measures the switch with every order alone on its
level: the first IO fill follows the last regular fill 2 cycles later, at the rate
of the pass, and an allocation whose regular volume lies in the market queue alone
ends 2 cycles later than the same book with its IO orders regular. Each pass holds
one fill every 2 cycles.

The export walk of each side takes the market queue, the through queue, the regular
plane, the IO plane and the outside queue. An order whose ``rsp_class`` is CO or IO
becomes one ``EXPORT`` op with ``BW_EXPORT_EXPIRE`` and never a first iceberg op,
and ``bw_ost`` sends it as a purge cancel with code 1 on the order's session. The
purge takes the regular plane and then the IO plane. Export and purge read the
side's ``BW_AGG_IO`` with its queue heads and skip the IO plane when it is zero, so
a book without IO orders is walked in the same cycles as in release 1.0.

A walker sets ``BW_WALK_SIBLING`` for a regular level from the level lookup's
``rsp_sibling``, because IO levels do not change until the walk reaches them. It
clears it for an IO level, because every walk takes a side's IO levels after the
regular levels at the same ticks have gone: the IO pass covers only ticks whose
regular orders all filled, and the export and purge take the whole regular plane
first.

The allocation checker follows each decision's extra volume and IO side. It holds
IO fills to the side opposite the surplus and to exactly the extra volume, the
regular fills of that side to whole orders, the regular plane ahead of the IO plane
in every walk, no level read beyond the equilibrium in either plane, each order's
class to the plane it was found in, and no sibling flag on an IO level's op.

Registers
---------

``bw_egr`` already passes every reject's reason, and ``bw_csr_counters`` counts
reasons 1 to 25. ``bw_csr`` adds ``AUCTION_KIND`` to the staging registers, the kind
to ``PHASE`` and 0x00010001 to ``VERSION``.

Budgets
=======

Trigger budget
--------------

The uncross price must be decided within L + 64 cycles of the cycle in which
``time_of_day`` reaches the end, for a trigger that finds no other uncross in the
scan unit and fewer than 16 decided uncrosses waiting for allocation. The table
counts a trigger that finds ``bw_alc`` idle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - ``time_of_day`` sample register in ``bw_top``
     - 1
   * - End compare and fire in ctl
     - 4
   * - ``UNCROSS`` op to the engine, behind at most one record op in flight
     - 11
   * - ``UNCROSS`` commit and notice
     - 6
   * - Scan job start: totals, summary, first row
     - 8
   * - Candidates
     - L
   * - Beyond-band test, alongside the candidates
     - 0
   * - Sum pipeline and decision
     - 10
   * - Head stage: price read, auction op into the op queue
     - 3
   * - Slack
     - 21

A trigger that comes while another instrument allocates, exports or purges adds
these cycles:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - ``UNCROSS`` op at the engine's op arbiter: an owed light op that another
       ``UNCROSS`` op has just passed
     - one grant at most
   * - Buy order store port drain: the walker's one read in flight
     - up to the order store's read latency
   * - Price read, behind the walker's reads that the port already accepted
     - as when idle
   * - Op queue into the engine: the op already presented ahead of the auction op
     - one grant, with no record op ahead of it (see Engine ops)
   * - Book engine: export, purge or fill ops it took before the ``UNCROSS`` op
     - 8 to 9 during the export of ``latency_export``

Export and purge ops are held from the ``UNCROSS`` notice (see Allocation
modules), so the engine is idle again when the auction op arrives. On release 1.2
the top-level test ``latency_export`` (``make top-latency_export-layout-1``) sees
the first beat of the auction result 52 to 55 cycles after the end for L = 2 during
a 2,000-order export or purge, and 498 to 502 cycles for L = 450 beside a
1,430-order one, so every end it measures is within L + 64. In the same run, ten
ends with L = 2 during the 2,010-order export bring its last message 321 cycles
later than with no end during it, and ten during the 2,012-order purge 331 cycles
later.

The arbiter keeps other record ops out from the grant of an ``UNCROSS`` op until the
auction or extension op is granted (see Engine ops), so the auction op meets neither
record ops nor an allocation op that waits behind them. The ``UNCROSS`` op itself
passes the record ops of other instruments that a full record path holds, as a
hold-list replay leaves it. A trigger that comes while the record path is full adds
these cycles:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Fired end at the select stage, while the execute stage holds another event
     - 1
   * - ``UNCROSS`` op in its lane at the engine's op arbiter: an owed light op that
       another ``UNCROSS`` op has just passed
     - one grant at most
   * - The record op that the arbiter holds while the order store's op queue is full
     - up to the rest of the op being worked on
   * - The op being worked on when the ``UNCROSS`` op reaches the order store
     - up to one op, about 8 cycles for a cancel
   * - Ops of the same instrument sent before the ``UNCROSS`` op
     - each its own time, as when idle

The last row holds records stamped before the end, which belong to the auction. An
add followed by a cancel of the same order, as a replay of held records brings, costs
about 13 cycles for both rows above it together. The top-level test
``latency_replay`` (``make top-latency_replay-layout-1``) sees the first beat of the
auction result 49 to 58 cycles after the end for L = 2 during such a replay beside a
1,527-order export, so every end it measures is within L + 64.

The top-level test ``latency`` (``make test-top``) sees the first beat of the auction
result 47 to 48 cycles plus L after the cycle in which ``time_of_day`` reaches the
end, for L of 2, 450 and 650, so the decision itself comes earlier still. The
``bw_unx`` unit test (``make test-unit-bw_unx``) holds each decision to L + 30
cycles after the uncross notice, with beyond-band books among its cases.

The engine keeps the level and totals entries of the order it last changed on each
side in a cache, and queues its level and bitmap writes (four deep) so a commit never
waits for a port a walker holds. Every op that sends a commit notice waits until both
queues have drained, so the scan, the walkers after a fence, and phase control never
see a book with writes still held. While no op is in the sequencer, dirty cache
entries are written back, so the tables catch up with the committed book within a few
idle cycles. A fill, purge or export that completes the only order of a level removes
the level without reading it, and the first such op at a level of several orders finds
it read ahead (see Level read ahead).

Port budget
-----------

Accesses per op on each single-port RAM, against one per cycle. A record op (add,
cancel or modify) must average 6 cycles or better with modifies in the mix, no
kind alone may take more than 8, and a fill must take 2.

.. list-table::
   :header-rows: 1

   * - RAM
     - Add
     - Cancel
     - Modify
     - Fill
     - Export
     - Scan step
   * - order-ID ways (each)
     - 1 read, at most 1 write
     - 1 read, 1 write
     - 1 read
     - 1 write when done
     - 1 write (0 for an iceberg's first)
     - 0
   * - order fields (each)
     - 1 or 2 writes
     - 1 read, up to 2 writes
     - 1 read; kept place 1 quantity write; move up to 2 writes of each link RAM,
       1 of the others
     - 1 read, 1 write, 1 neighbour write when done, and the walker's read
     - 1 read, up to 2 writes (0 for an iceberg's first), and the walker's read
     - 0
   * - level ways (each)
     - 1 read, 1 write
     - 1 read, 1 write
     - 1 probe when the new place is in band, 1 read of the level left unless cached
       or the same, 1 write for each level touched
     - 1 read, 1 write (0 reads when cached or when the order is alone on its
       level; the first op at a level of several orders reads it ahead)
     - as a fill
     - 1 read
   * - bitmap rows
     - 0 or 1 write (row cached)
     - 0 or 1 write
     - 0, 1 or 2 writes
     - 0 or 1 write
     - 0 or 1 write
     - 1 read per non-empty row
   * - queue and totals
     - 1 read, 1 write
     - 1 read, 1 write
     - 1 read, 1 write
     - 0 (cached during an allocation)
     - as a fill
     - 1 read per scan

The ``bw_eng`` unit test measures, with the store 75% full and averaged over four
rounds, adds at 4.8, cancels at 4.5 and modifies (half kept, half moved) at 5.0
cycles per op, and a third each of adds, cancels and modifies at 5.1 to 5.3 cycles
per record op, on its two seeds on release 1.2 (``make test-unit-bw_eng``).

A fill, purge or export that commits in its read cycle reads the next such op's order
at once, in the same cycle, so that a run of them needs no issue cycle. The
previous link is read too. When the committing op writes a previous link in that
cycle (the new head of its queue), the write is held in a one-entry buffer beside
``u_prev`` and reaches the RAM in the next cycle, which no read of ``u_prev`` may use.
A read of the link being written takes it from the buffer. The chained order's
previous link is therefore known in its read cycle, which the removal of an order
alone on its level needs. A removal whose read comes in the cycle of that held write,
chained or not, goes without the link, and reads it later only when the order is not
at the head of its queue. When its order is alone on a level that the cache does not
hold, it reads the level instead of removing it without a read, which costs the read's
3 cycles and any write-back. A modify's read waits for that cycle instead.

With every order alone on its level, each fill costs one walker lookup and one
engine clear on the level table, and a bitmap search and clear, so one fill every 2
cycles uses those ports fully. An export of orders alone on their levels costs the
level table the same two accesses per message. There a walker with 3 or more heads
lets the order store's queued write go first, and a walker with fewer looks up first. The top-level test ``alloc_rate`` measures this case
at one report every 2.000 cycles (``make test-top``).

Records and a large export or purge share the engine. A full-rate feed delivers a
record every 8 cycles and a record op may take 6, so the records need up to 6 of every
8 engine cycles, and more when one record's op waits for the one before it (the
``export_wait`` feed cancels each order right after adding it). An ``EXPORT`` or
``PURGE`` op costs the order store least right behind another one (1.84 and 1.85
cycles per export op on the two seeds of the ``bw_eng`` unit test on release 1.2,
``make test-unit-bw_eng``) and more between two record ops, and a record that waits
behind light ops makes the records after it queue too. The arbiter therefore grants records first and lets light ops in as bursts of up
to eight, each opened only while no record waits. A record then waits behind at most
seven light ops, and the export or purge runs in the engine cycles the records leave.
In ``export_wait`` (full size, ``make test-top``) the export sends one message every
17.7 cycles (24,000 orders in 27,429 messages) and hands off 486,602 cycles (1.22 ms
at 400 MHz) after the end, and the purge removes one order every 17.8 cycles and
reaches closed 428,494 cycles after the command, with ingress ``tready`` low on 0.379%
and 0.000% of the cycles of each. Fills keep the uncross-first order, because a fill
every 2 cycles already uses the level table and bitmap ports fully.

Record ops also wait while an uncross is decided (see Engine ops), from the grant of
its ``UNCROSS`` op until its result op is granted, about L + 35 cycles. Ingress holds
32 records, about 250 cycles of a full-rate feed, so by that count ``tready`` drops
only during the scan of a book with more than about 200 prices. In ``export_wait`` the
large book's own end (about 2,000 prices) makes the longest record wait of the test,
2,049 cycles.

Level read ahead
----------------

When a side moves from one level of several orders to the next, its first op there
needs the new level's entry. Read at that point, the entry would hold the op for 3
cycles, and at one op every 2 cycles the order store has no spare port to win them
back. This holds for every op that a walker sends: ``FILL``, ``PURGE`` and ``EXPORT``,
an expiry and both ops of an iceberg included. The walker therefore gives each of
these ops the location, band index and class of the order's level as its level lookup
found them, and sets ``BW_AUX_LEVEL_AHEAD`` when the level held more than one order.
An order of the market, through or outside queue carries zeros.

``bw_ost_ahead`` keeps three read-ahead entries per side. An entry is wanted, in
flight or held, and it carries the level's location, key and, once held, its entry.
A request is made for a level that neither the side's cache entry nor one of its
read-ahead entries has, in two cases:

* while a walker op with ``BW_AUX_LEVEL_AHEAD`` is presented at the order store's
  input, from the cycle after the arbiter grants it until the order store takes it;
* while an export or purge sends its buys first and the waiting sell walker's first op
  carries ``BW_AUX_LEVEL_AHEAD``. Allocation names that op's level to the order store
  from a register (``ahead_hint_valid`` and the level's location, key and class), and
  the hint asks only in a cycle in which no sell op is presented.

At most five walker ops stand between the input and the read cycle (the arbiter's
register, the two entries of the op queue, the next op and the current op), and the
ops of a level of several orders take at least two of those places, so three entries
per side hold every level that is still to be reached there. The hint names a level
only while no sell op of the job has left its walker, so that level is the first the
sells reach. The entries of a side form a ring in the order of their requests. A
request takes the side's oldest entry once that entry is free, and otherwise waits,
because the older levels are reached first. The op stays presented, and each later op
of its level asks again. Each entry has at most one read in flight, and a side's
wanted entries go out oldest first. The read's tag names its entry. The read goes
with the level's key, so it also returns whether the other class's level at that price is live. On the level
port it goes after queued writes, flushes and the op's own read or probe, and ahead of
a victim write-back unless that read or probe waits for it, because a read ahead that
passes a write of its level is let go as stale. Behind an egress that takes one message every 2
cycles, an op is presented for about 6 cycles before its read cycle, and the read
answers in 3.

In its read cycle, an op that removes quantity (a ``FILL``, a ``PURGE``, or an
``EXPORT`` without ``BW_EXPORT_FIRST``) and carries ``BW_AUX_LEVEL_AHEAD`` looks for its
level in the cache and then in its side's read-ahead entries, by the location that the
op carries, so it waits for no store read. The book engine checker asserts that this
location is the order's own.

* A held entry is taken at once when the side's cache entry is clean or the side's
  victim buffer is free, and the buffer holds no level at the entry's price. The entry
  replaces the side's cache entry, a dirty cache entry goes to the side's victim
  buffer, and the op commits in its read cycle.
* Any other live entry of that location (held, in flight or wanted) serves as the
  op's level read, and no read is sent. The op waits as it would for a read, and the
  entry is taken, under the same conditions, once it is held. The op may commit in
  that cycle. A live entry is never replaced, so it stays until it is taken or
  dropped.
* When no entry of that location is live, or the one that serves is dropped, the op
  reads the level, and that read drops any entry of the same location.

A read-ahead entry is dropped, and a read still in flight is let go, when a write for
its instrument, side and band index is queued or reaches the table, when a write
reaches its location, when the cache reads the same level, or when a notice op
flushes the cache. A held entry therefore equals the table's entry, and the flag of
the other class's level is corrected from the replaced cache entry as for a read.

Each side has its own victim buffer for the dirty entry that a read or a taken read
ahead replaces, so both sides can move to new levels in consecutive cycles, as an
allocation's walkers do when they reach their next levels together. A write-back
leaves once no queued write, flush, op's read or read ahead wants the level port, so
it waits behind at most the reads of the six read-ahead entries. Until both buffers' write-backs have
reached the table, every level read waits, a notice op waits as it does for the write
queues, and an order alone on a level that either buffer holds is read instead of
being removed without a read. A read that must itself replace a dirty entry while its
side's buffer is busy moves that entry in only once the buffer has drained, because
the read's answer would otherwise overwrite it.

The top-level test ``io_alloc_rate`` (``make top-io_alloc_rate-layout-1``) gives one
report every 2.000 cycles over the middle 80% of the DR-37 book's 600 reports (2.002
over all), with 150 orders on each regular level. Without the read ahead the move
from the buy level at 2000 to the one at 1030 cost 2 cycles (2.004). The third book
of ``alloc_rate`` (``make top-alloc_rate-layout-1``), four levels of 100 orders a
side whose walkers move together, gives 2.000 (2.001 over all). The top-level test
``alloc_shapes`` (``make top-alloc_shapes-layout-1``) gives 2.000 for each of its 24
books, among them 40 levels of 3 a side whose walkers move together and buys alone on
their levels against one deep sell level after an export.

The top-level test ``export_rate`` (``make top-export_rate-layout-1``) gives one
message every 2.000 cycles for every book with levels of two, four or twelve orders,
IO and closing auction books and icebergs included. Three orders a level give 2.005,
from one gap where the export switches from buys to sells. Books of orders alone on
their levels miss it: 2.021 to 2.031 cycles per message with a level at every band
index and 2.126 with one at every third. There each export op and its walker's read take the order
RAMs for 2 cycles of every 2, and the walker's bitmap search finds one level every 2
cycles, or 5 where it continues into the next row, so every row the walk crosses costs
a message slot that the walker cannot win back.

Allocation bound
----------------

An allocation ends with its ``FENCE`` op within 25 cycles of the decision for one
order a side, when the job queue is empty, the engine accepts an op at least every
other cycle and commits each fence two cycles after it is sent; this is proved at a
small size (``make formal``), and the same proof fails at 24 cycles. The count
includes the head stage. With a price to read, the walkers start five cycles after
the decision is taken: the price request, its response, the auction op and the job
into their queues, the sequencer's take of the job, and the walkers' start. A
decision whose price needs no read saves two of them. The export of the residual
book and the ``DONE`` op follow, and the whole job ends within 60 cycles (54 at the
slowest) at two orders a side in the allocation proof's simulation
(``make test-unit-bw_formal_alc``). Beyond that a job takes one fill op every 2
cycles per order touched, and one export op every 1 to 2 cycles per order left in
the book. The proof's book holds regular orders only, so the bound does not yet
cover an IO pass.

