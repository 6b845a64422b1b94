=============
Formal proofs
=============

Six harnesses carry proofs at small sizes: the order store's handle free list
(``bw_ost_free``), the order-ID table (``bw_oid``), allocation (``bw_alc``), the
order store with its tables in the book engine (``bw_eng``), the occupancy bitmap
(``bw_bmp``) and the engine op arbiter (``bw_eng_arb``). Each
proof has a harness in ``formal/<name>/`` that instantiates the unit, drives its
inputs from free variables, and turns the free variables into legal stimulus itself,
so a requester rule is enforced by gating and not by an assumption on the inputs.
The properties are immediate assertions, because the proof front end takes no
sequences, and the same harness carries each of them a second time as a concurrent
assertion. That second form is compiled only for simulation.

You run every proof with ``make formal``. Each ``.sby`` file is one job and one
make target (``make formal-bw_formal_oid``), so ``make -j formal`` runs them side by
side. ``make formal`` fails when any job does not end in PASS, so an undecided or
bounded-out job counts as a failure. A job listed in the known issues and in
``dv/known_failures.txt`` is reported as a known failure instead and does not stop
the target, and a listed job that passes fails it. No job is listed. The results
and times in the table below are those of ``make -j3 formal`` on the RTL of
revision ``976d8d9`` (release 1.4), on a machine shared with other work. The 27
jobs then in the tree passed in 41 minutes, and the two arbiter jobs, added on the
same RTL, passed afterwards (``make formal-bw_formal_arb
formal-bw_formal_arb_reach``). Each time is the process time of one job, front end
included. Together the 29 jobs take 93 minutes of processor time, which is more than
the CI's half hour for all its steps allows (Known issues, Formal run time). The
allocation bound holds for an allocation that no other uncross interrupts: each
uncross that starts during it
pauses its walker ops until that uncross's auction op is queued. The allocation
harness sends no ``UNCROSS`` notice, so that hold never engages in it.

Proofs
======

.. list-table::
   :header-rows: 1

   * - Job
     - Unit, size and start
     - Engine
     - Depth
     - Time (minutes)
     - Result
   * - ``bw_formal_free``
     - ``bw_ost_free``, ``NUM_ORDERS`` = 4
     - PDR
     - unbounded
     - under 0.1
     - PASS
   * - ``bw_formal_oid``
     - ``bw_oid``, ``OID_BUCKETS`` = 2, any ops from reset
     - BMC
     - 22 cycles
     - 1.5
     - PASS
   * - ``bw_formal_oid_table``
     - ``bw_oid``, ``OID_BUCKETS`` = 2, any ops from any idle table
     - BMC
     - 14 cycles
     - 3.2
     - PASS
   * - ``bw_formal_oid_chain``
     - ``bw_oid``, one insert from any idle table
     - BMC
     - 17 cycles, chains of up to two evictions
     - 2.2
     - PASS
   * - ``bw_formal_oid_lookup``
     - ``bw_oid``, one lookup from any idle table
     - BMC
     - 6 cycles, to the end of the op
     - 0.3
     - PASS
   * - ``bw_formal_oid_delete``
     - ``bw_oid``, one delete from any idle table
     - BMC
     - 4 cycles, to the end of the op
     - 0.4
     - PASS
   * - ``bw_formal_oid_insert``
     - ``bw_oid``, one insert or release from any idle table
     - BMC
     - 9 cycles, to the end of the op or its first eviction step
     - 0.5
     - PASS
   * - ``bw_formal_oid_step``
     - ``bw_oid``, one eviction step from any chain state
     - BMC
     - 5 cycles, to the end of the step
     - 0.5
     - PASS
   * - ``bw_formal_alc``
     - ``bw_alc``, one regular order per side, no IO order
     - BMC
     - 28 cycles, which covers the allocation and a short export
     - 0.9
     - PASS
   * - ``bw_formal_alc_io``
     - ``bw_alc``, one regular and one IO order per side
     - BMC
     - 20 cycles
     - 0.2
     - PASS
   * - ``bw_formal_alc_two``
     - ``bw_alc``, two regular orders per side, no IO order
     - BMC
     - 22 cycles
     - 2.2
     - PASS
   * - ``bw_formal_bmp``
     - ``bw_bmp``, 2 instruments, 4 rows of 4 ticks, changes, buy walker, scan and
       summary reads from reset
     - BMC
     - 18 cycles
     - 18.1
     - PASS
   * - ``bw_formal_bmp_two``
     - ``bw_bmp``, 2 instruments, 4 rows of 4 ticks, changes, both walkers and summary
       reads from reset
     - BMC
     - 14 cycles
     - 10.3
     - PASS
   * - ``bw_formal_bmp_reach``
     - ``bw_bmp``, as ``bw_formal_bmp``, covers only
     - BMC cover
     - 16 cycles
     - 2.2
     - PASS
   * - ``bw_formal_ost``
     - ``bw_eng``, 4 handles, any ops from reset
     - BMC
     - 16 cycles
     - 4.3
     - PASS
   * - ``bw_formal_ost_reset``
     - ``bw_eng``, 4 handles, from reset to the first quiet book
     - BMC
     - 9 cycles
     - 0.6
     - PASS
   * - ``bw_formal_ost_idle``
     - ``bw_eng``, one cycle from any quiet engine
     - BMC
     - 3 cycles
     - 0.6
     - PASS
   * - ``bw_formal_ost_add``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 15 cycles, to the end of the op
     - 3.3
     - PASS
   * - ``bw_formal_ost_cancel``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 16 cycles, to the end of the op
     - 7.0
     - PASS
   * - ``bw_formal_ost_modify_keep``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 17 cycles, to the end of the op
     - 4.0
     - PASS
   * - ``bw_formal_ost_modify_move``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 18 cycles, to the end of the op
     - 11.0
     - PASS
   * - ``bw_formal_ost_fill_full``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 13 cycles, to the end of the op
     - 4.5
     - PASS
   * - ``bw_formal_ost_fill_part``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 13 cycles, to the end of the op
     - 3.5
     - PASS
   * - ``bw_formal_ost_export``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 13 cycles, to the end of the op
     - 4.0
     - PASS
   * - ``bw_formal_ost_purge``
     - ``bw_eng``, 4 handles, one op from any quiet book
     - BMC
     - 13 cycles, to the end of the op
     - 4.4
     - PASS
   * - ``bw_formal_ost_book_record``
     - the reference book alone, one add, cancel or modify from any book in shape
     - BMC
     - 2 cycles, to the end of the commit
     - 2.7
     - PASS
   * - ``bw_formal_ost_book_run``
     - the reference book alone, one fill, purge or export from any book in shape
     - BMC
     - 2 cycles, to the end of the commit
     - 0.6
     - PASS

   * - ``bw_formal_arb``
     - ``bw_eng_arb``, free requesters and flags from reset
     - PDR
     - unbounded
     - 0.1
     - PASS
   * - ``bw_formal_arb_reach``
     - ``bw_eng_arb``, as ``bw_formal_arb``, covers only
     - BMC cover
     - 36 cycles
     - 0.1
     - PASS

Steps of an induction
=====================

The order store and order-ID proofs are steps of an induction over ops. A job does
not start from reset. Every register and RAM word of the unit starts free, and the
harness assumes in the first cycle only that the unit is quiet and that the
invariant of its section below holds. It then sends one op of one kind, with free
fields, and checks the invariant once the unit is quiet again. A job from reset
shows that the first quiet state meets the invariant.

Such a job is a bounded model check, and its depth makes it a complete proof of the
step. The harness asserts that the op has been sent, has committed and has its
message, and that the unit is quiet, by a fixed cycle (the job's ``BOUND``), and the
depth reaches that cycle. The start is quiet, so nothing of an earlier op is left in
the unit, and the op is the only input that it takes. Every run of the op from every
start state is therefore followed until the op is over. An op that took longer than
``BOUND`` cycles in any of them would fail the job, so the bound is proved, not
assumed, and no state past the depth is left unchecked. The bound must be at least
the op's longest run, in cycles from the quiet start, with egress ready low for at
most one cycle at a time.

The quiet conditions that a job assumes at its start are the ones that it asserts at
``BOUND``, so they are carried from op to op as well, and a condition added to them
is proved by the same jobs. By induction on the number of ops, every state that a
sequence of ops reaches at a quiet point then meets the invariant, as long as each
op is sent once the unit is quiet and each is of a kind and with fields that some
job covers. The state the invariant leaves free (stale pipeline registers, cache
tags, arbiter counters, the bitmap) is free in the jobs too, so every reachable
quiet state is among the start states. Ops that overlap in the pipeline, which is
how the phase unit sends a burst of records, are outside this argument. They are
checked by the simulation twins, and for the order-ID table by the bounded
``bw_formal_oid_table`` job.

The order store jobs check the invariant once, in the cycle at ``BOUND``, so the
solver looks at that cycle only. The next op may start at the first quiet cycle,
which can come earlier. ``bw_formal_ost_idle`` closes that gap: from any quiet
engine it shows that one cycle changes nothing that the invariant reads and commits
nothing, so the invariant held from the first quiet cycle on. The properties of
single cycles (every commit belongs to an op that was sent, an add takes a handle
that no order holds, a quiet engine stays quiet until the next op, and the engine
is quiet after 4 calm cycles) are gathered in a flag that is checked at ``BOUND``
as well.

Handle free list
----------------

The harness takes a handle only when the list offers one (``ready`` and
``available``), and gives back only a handle that it holds, never in the cycle of a
take. It keeps the set of live handles in a shadow register. The proof states that:

* a handle handed out is in range and not live;
* the free count plus the live count equals ``NUM_ORDERS``;
* when ``ready`` is high, ``available`` is high exactly when a handle is free;
* when exactly one handle is free, it is the one offered, so a freed handle comes
  back.

PDR finds an inductive invariant, so the result holds for every trace. The same
harness was also proved at ``NUM_ORDERS`` = 8, which takes about three minutes
and is left out of ``make formal``.

Order-ID table
--------------

The harness follows the order store's rules: no lookup while an insert is owed or a
reserving lookup is in flight, an insert or release only when one is owed and only
for the reserved key, and no delete in the three cycles after an insert, because the
order store learns a new location from the notice first. One watched key, chosen
during reset or left free by a job that starts out of reset, carries handle 1 and
every other key handle 0, so the location notices show where the watched key is.
The proof narrows the session to 1 bit, the client order ID to 4 bits and the handle
to 2 bits through the width defines. The hash of a narrow key equals the hash of the
same key zero-extended to full width, so the placement is the one of the full-size
table.

The invariant of an idle table is that every valid way entry sits in a bucket of its
own hash, every entry carries a narrow key and the handle of its key, no key is held
twice in the ways and the stash, and the stash count matches its valid bits, with
the pipeline, the chain and the requester idle. The harness reads the way RAMs and
the stash by path and asserts at every idle cycle that:

* the watched key is held in exactly one place while it is live (inserted and not
  deleted at its current location), at the location last reported, and nowhere
  otherwise;
* its entry sits in a bucket of its own hash and carries handle 1, and the stash
  count matches its valid bits;
* a lookup of the watched key finds it exactly while it is live, with handle 1, at
  the location last reported, and never with ``rsp_full``;
* ``stash_used`` never exceeds 8, and a response never comes without a lookup.

The watched key is free, so these hold for every key, and a second copy of a key or
a lost key breaks the first of them. The lookup, delete and insert jobs each send
one op in the first cycle from any idle table that meets the invariant, and the
notice port takes every notice, as the order store's does. A delete names a held
entry, as the order store's do. The insert job sends a reserving lookup and then the
owed insert or release.

An insert that finds both buckets of its key full starts a displacement chain of up
to eight evictions, three cycles each, and a chain that ends in the stash leaves the
table idle 33 cycles after the lookup. A job that ran one insert to that end, 34
cycles deep, did not decide (Known issues, Proof depths), so the chain is proved
step by step. At the start of each eviction step the chain invariant holds: the
table meets the invariant above except that the key being moved is held nowhere,
that key is narrow and carries its own handle, the stash has room, the last notice
names an entry as the table holds it, and the watched key is where the notices put
it or is the key being moved. The harness asserts it in every cycle that starts a
step. The insert job follows the op until the table is idle or the first step
starts, and ``bw_formal_oid_step`` starts from any state that meets the chain
invariant with no other request in flight and shows that one step ends either idle,
with the table invariant, or at the next step with one more eviction. The count
never passes eight, so every chain ends, and by induction on its steps every insert
leaves a table that meets the invariant.

The reset job sends any requests from reset for 22 cycles, and the table job sends
any requests, deletes of any location among them, for 14 cycles from any idle table
that meets the invariant. These two keep the notice port's ready free and reach
requests that overlap in the pipeline.

Allocation
----------

The harness fixes a book during reset. Per side it holds up to ``ORDERS`` regular
orders, each live or not, in the market queue or on a level, and up to
``IO_ORDERS`` IO orders on IO levels, each live or not. Every order has a tick and
a non-zero quantity. The harness answers the walkers' bitmap searches from the plane
they name and their level reads from the levels of the class they name, with the
flag for the other class's level at that tick. It answers queue-total reads with
the side's IO quantity and order reads with the order's class, each one cycle after
the request. It offers one decision right after reset, with a free outcome, uncross
tick, price source and beyond-band flag (for an extension or no trade), and derives
its volume as the scan unit does:

* v0 is the smaller of what each side's regular orders offer at the uncross tick;
* the IO side (``dec_io_side``) is the sell side when the buy side offers more, else
  the buy side;
* in a trade with v0 above zero, the extra volume (``dec_extra``) is the smaller of
  the surplus and what the IO side's IO orders offer at the uncross tick, and it is
  zero otherwise;
* the volume is V = v0 + extra.

The book does not change under the job, so the residual export that follows every
outcome but an extension names every live order. The harness holds ``m_op_ready``
low at most one cycle in a row (``PERIOD`` = 2), and commits each ``FENCE`` two
cycles after it is sent. The walkers' read ports are always ready, since their
arbitration belongs to the storage units. The proof states that:

* every ``FILL`` belongs to a trade, comes after the auction op and before the fence,
  and names an order on the executable side of the price that was not filled before,
  with a fill of at least 1 and at most its quantity, and it names an IO order only
  on the IO side, so no IO order on the surplus side fills;
* every ``EXPORT`` comes after the auction op of an outcome other than an
  extension, in a trade only once the allocation's fence has committed, and names a
  live order that was not exported before, with the expiry flag set exactly for an
  IO order;
* at the allocation's fence each side's fills sum to V and the IO side's IO fills
  sum to the extra volume, and at the ``DONE`` op a fence came first for every
  outcome but an extension;
* the first ``FENCE`` (the end of the fills in a trade, the end of the export after
  no cross or no trade), or an extension's ``DONE``, is sent within ``STEP_BOUND``
  cycles of the decision, and the ``DONE`` op within ``BOUND`` cycles.

The decision passes through the head stage, which reads the price, sends the
auction op and queues the job before the sequencer starts the walkers, so the
walkers start five cycles after the decision is taken and the bound counts those
cycles. Three jobs run the harness. Each narrows quantities to 4 bits, sums to 6
bits, handles to 3 bits and ticks to 3 bits.

.. list-table::
   :header-rows: 1

   * - Job
     - Book a side
     - Step bound
     - Depth
     - What it decides
   * - ``make formal-bw_formal_alc``
     - one regular order, no IO order
     - 25
     - 28
     - every property and the step bound, so it is a complete proof of the step
       bound for that book size
   * - ``make formal-bw_formal_alc_io``
     - one regular and one IO order
     - 35
     - 20
     - the first three properties for every op sent within the depth, not the step
       bound
   * - ``make formal-bw_formal_alc_two``
     - two regular orders, no IO order
     - 42
     - 22
     - every fill sent within the depth, and the volume only for allocations that
       end within it

The step bound of 35 cycles for the IO book is the release 1.0 bound of 25 cycles,
plus the IO pass's switch cost of at most 8 cycles from the specification and 2
cycles for the one further fill. A depth of 38 cycles would cover the whole step
bound, but the solver's time per cycle of depth grew beyond the time available.
A run to 38 cycles had decided every cycle up to 34 after 35 minutes beside other
builds, taking 3 to 5 minutes for each of its last cycles, and it was stopped there.
The job runs in the CI, where its time per cycle of depth must fit beside every
other step, so it is set to 20 cycles, and its step bound rests on the simulation
below. The job with one regular order a side passes in 2.3 minutes, and fails at
cycle 26 with a step bound of 24. The two-order job keeps its book without IO
orders, as in release 1.0, and is set to 22 cycles, short of its 25 cycles in
release 1.0, because its harness now also carries the IO orders' logic. A run of the
IO job with a property-directed reachability engine in place of the bounded check
proved 5 of its assertion outputs for every depth and had left the others undecided
when it was stopped after 6.5 minutes.

A planted fault that hands the extra volume to the surplus side's walker instead of
the IO side's makes the IO job fail at cycle 16 on the volume check, and it makes
the simulation twin fail 128 of 400 cases, with the new IO-side and extra-volume
assertions among those that fire. An earlier run with a ``DONE`` bound of 40
cycles found a job that ran past 40 cycles, and the ``DONE`` op of a trade comes
after a second fence and the export, past every depth above, so the ``DONE`` bound
rests on the simulation. Purge jobs, CO orders, through-band orders,
orders outside the band and icebergs (the harness shows every order fully
displayed) are not part of these proofs.

The simulation twin (``make test-unit-bw_formal_alc``) runs the same harness with
two regular and two IO orders a side at full widths, with every property above as a
concurrent assertion. Its bench compares the fills with a reference that fills the
IO side's regular orders and then its IO levels from the best price, checks the
harness's V, extra volume and IO side, and fails if no case filled an extra volume.
Its bounds are 42 cycles to the first fence (the release 1.0 figure of 30 for two
orders a side, plus 8 for the switch and 2 for each IO fill) and 96 cycles to the
``DONE`` op (the release 1.0 figure of 60, plus 12 for the IO pass and 12 a side for
exporting the IO levels, which allows 8 to switch planes and 2 for each IO order).
Over seeds 1 and 2 the slowest first fence came 34 cycles after the decision and the
slowest ``DONE`` op 64 cycles after it, and 133 and 123 of the 400 cases a seed
filled an extra volume. The same bench built with one regular and one IO order a
side saw at most 27 cycles to the first fence over four seeds.

Order store
-----------

The harness instantiates the whole book engine (``bw_eng``) with one instrument,
4 handles and 2 buckets in each hash table, and drives its record and uncross op
ports itself. A defines file narrows the widths for the proof: a key of 3 bits of
client order ID with a session of 1 bit, handles of 3 bits, quantities of 3 bits,
prices of 2 bits and a band of 16 ticks in four rows of four. Sums stay 33 bits wide
because the indicative message takes an imbalance wider than 32 bits. The level
and queue entries are laid out again for those widths, with their key bits in place.
Limit orders take one of four prices: two in-band ticks, and one price through the
band and one outside it on each side. Market orders go to the market queue. Every
order is a regular order, so no level or total of the IO class is ever live.

A reference book (``bw_formal_ost_book``) holds, for every handle, whether it is
live, the order's fields, its queue and its rank in that queue, and for every queue
its count, total, head and tail, with each side's in-band total, the number of
levels and the number of live orders. At each commit of the engine it takes the
oldest op sent and changes as the specification says: an add is rejected when its
key is live or the store is full, a cancel or modify of an unknown key is rejected,
a modify that changes side or type is rejected, a modify keeps its place when the
price is the same (or it is a market order) and the quantity does not grow, and
otherwise it moves to the tail of its new queue. An add takes the handle that the
free list offers, and the harness asserts that no order holds it. At a quiet point
the harness reads the order store, the free list, the level ways and stash, the
special queues and totals of ``bw_agg``, the order-ID ways and stash and both caches
by path, and asserts that:

* the free list holds distinct handles below its fresh count, with the top register
  not also on the stack and a stack only under a valid top, exactly the handles the
  book does not hold are free, and ``orders_live`` matches (``free_ok``);
* every live order has the book's fields and the regular class, its remaining and
  displayed quantity, and next and previous links to its neighbours by rank
  (``orders_ok``);
* every valid level way is a regular level on one of the two prices in a bucket of
  its own hash, with the count, total, head and tail of its queue, at the location
  its head keeps, every in-band order's location holds its level, the level count
  matches, and the level stash is empty, which holds because the ways have room for
  every level of this book (``levels_ok``);
* the market, through and outside queues of each side hold the book's count, total,
  head and tail, each side's in-band total matches, and its IO total is zero
  (``specials_ok``);
* every valid order-ID entry names a live order, with its key, at the location that
  order keeps, in a bucket of its own hash, every live order's location holds its
  entry, and the stash count matches (``hash_ok``);
* every valid cached level is a level of its own side, holds what its way holds and
  has no IO level beside it, and every valid cached total holds what the table
  holds (``cache_ok``).

These say that no order is lost or duplicated: every live order sits in exactly one
queue, once, and in exactly one order-ID slot, and no free handle is named by a
queue, a level or an order-ID entry. The invariant that a job assumes is these
properties, the book's own shape, and quiet: every op has its message, the
sequencer is idle, no ``UNCROSS`` op is inside the engine, no cached level or total
is dirty, no write-back, deferred tail link, held previous-link write or queued write
is pending, no level read-ahead is wanted or in flight, no replacement waits for a
victim buffer, no level read is being served from a read-ahead entry, and every
pipeline, FIFO and request queue of the engine and its tables is empty, each FIFO
with equal pointers, the table clears are done and the bitmap walkers are idle.

The book's shape is that ranks run from 0 without a gap in every queue, no two
orders share a key, the fields agree with the place, and the kept counts, totals,
heads and tails, the in-band totals and the two counts are those of the orders.
The engine's totals are compared with the book's kept ones, which change by the
same amounts, because a sum kept step by step against one summed over the orders is
costly arithmetic for the solver beside the engine. Two jobs prove the shape on the
book alone instead: from any book in shape, one commit of a record op
(``bw_formal_ost_book_record``) or of a fill, purge or export
(``bw_formal_ost_book_run``) that the engine can commit leaves it in shape. The
engine jobs assume the shape at the start and leave it to those two jobs.

There is one engine job for each op kind. A record op has any key, side and type, a
price of the four, a quantity of 1 to 7 and a displayed quantity of 0 to 7. A fill,
purge or export names any live order at any rank (allocation only takes the head,
so this covers more), a full fill takes what remains, a partial fill 1 to one less,
and an export may carry the flag of an iceberg's first message, which frees
nothing. The modify-keep job also takes the modifies that are rejected, so the two
modify jobs cover every modify. Egress ready may drop for one cycle at a time. The
walker and scan ports are idle, and no notice or indicative op is sent. Each job
runs to a depth of ``BOUND`` + 1 cycles, because the op is chosen in cycle 0.

.. list-table::
   :header-rows: 1

   * - Job
     - Op
     - ``BOUND``
   * - ``bw_formal_ost_add``
     - any add
     - 14
   * - ``bw_formal_ost_cancel``
     - any cancel
     - 15
   * - ``bw_formal_ost_modify_keep``
     - a modify that keeps its place or is rejected
     - 16
   * - ``bw_formal_ost_modify_move``
     - a modify that loses its place
     - 17
   * - ``bw_formal_ost_fill_full``
     - a fill of all that remains
     - 12
   * - ``bw_formal_ost_fill_part``
     - a fill of part of what remains
     - 12
   * - ``bw_formal_ost_export``
     - an export, first message of an iceberg or not
     - 12
   * - ``bw_formal_ost_purge``
     - a purge
     - 12

The bounds of the cancel, modify-move, fill, export and purge jobs are the longest
single ops seen in simulation (Simulation), and the add and modify-keep jobs, which
decided first, keep a looser bound. A tighter bound costs the solver less. The jobs
use SMT-based BMC with Bitwuzla on the word-level model and check the cycle at
``BOUND`` only. At this size the order-ID table never fills two buckets, so
the engine jobs reach no displacement chain, which the order-ID jobs cover, and no
level reaches the level stash. The bitmap is not part of the invariant and starts
free, since it changes only when the engine's bitmap writes take their turn.
Message contents are not checked.

The proof front end turns the local variables of two functions of the level table's
way picker into latches, which end up beside ``s1_bucket0_reg`` and the stash index
registers. The script deletes them, and the registers then drive those nets. The
stash index only matters for a level placed in the stash, and the stash stays empty
at this size, which the proof checks.

The level read-ahead adds state to the cache that a quiet engine must not hold. The
quiet conditions include no wanted, awaited or stale read-ahead in any of the three
entries of either side, no replacement waiting for a victim buffer, no served level
read and no level read of the cache in flight, and ``cache_ok`` also states that every
held read-ahead entry is what its way holds.
Before the wait for the victim buffer was among them, the partial fill job failed at
cycle 12 on ``levels_ok``. Its trace started with that wait set and the victim
buffer holding a level entry of all ones, which the cache wrote to the level table
in cycle 1, before the op had committed. An engine never holds that state at a
quiet point, because the cache stays busy for the op that set the wait until the
waiting entry has been written back, so the failure was a gap in the harness and
not a fault of the engine. With the wait among the quiet conditions the partial fill
job passes, and every step job asserts the wait clear at its end.

Queue proof from reset
----------------------

The bounded job of release 1.0 stays in ``make formal`` beside the step jobs,
because it also sends ops that overlap in the engine's pipeline, which no step job
does (Known issues, Proof depths). Its harness
(``bw_formal_ost_queue``) instantiates the same engine with 4 handles and 2-bit
client order IDs at full widths, sends record ops back to back from reset, or a run
of fills or purges of one queue at a quiet point, and at every quiet point walks
each queue from its head and checks its links, counts and totals, that every live
handle is in exactly one queue and has exactly one order-ID entry, and that the free
list, the level placement and the caches agree with the tables. The job is a
bounded model check from reset to a depth of 16 cycles (``make
formal-bw_formal_ost``). The first quiet point with a live order comes at cycle 15,
so it reaches single record ops only. It passed on release 1.4 in 4.3 minutes of
processor time. Its simulation twin (``make test-unit-bw_formal_ost_queue``) passed
with seeds 1 and 2 in the CI run of revision ``a57d757``.

Occupancy bitmap
----------------

The harness (``bw_formal_bmp``) instantiates ``bw_bmp`` with 2 instruments, and a
defines file narrows the band to 16 ticks in four rows of four (``BW_TICK_W`` 4,
``BW_ROW_W`` 2, ``BW_BAND_ROWS`` 4, ``BW_WORD_BITS`` 4). The unit and its walkers are
written against these macros and narrow without change. They take for granted that
``BW_BAND_ROWS`` is 2 to the power ``BW_ROW_W`` and that ``BW_WORD_BITS`` is 2 to
the power ``BW_TICK_W`` minus ``BW_ROW_W``, which nothing in the RTL checks, so the
harness refuses other widths when it is elaborated.

The harness sends engine changes (a set or clear of one bit of one plane), searches
on both walker ports, scan row reads of either priority and summary reads, all from
free variables. Each requester holds a request until it is taken, and a walker port
keeps at most one search open and may send the next one in the cycle of the answer.
A search may continue from the tick last found, one further in the same instrument,
plane and direction, which the walker answers from its held row or its row read
ahead. A shadow bitmap takes every change that the unit accepts. The proof states
that:

* every walker answer is the set bit of the shadow nearest the request's tick,
  inclusive, in its plane and direction, or not found when there is none, with the
  shadow as it stood when the search was taken;
* no change inside a running search's range (its instrument and plane, at or beyond
  its start tick) is accepted from the cycle the search is taken until its answer,
  while a change outside it may go ahead;
* every scan row answer comes 2 cycles after its read and equals the shadow row as it
  stood then, and every summary read equals the shadow's row occupancy one cycle
  earlier;
* a walker search is answered within 12 cycles while no scan request is valid, and
  an engine change is accepted within 16 cycles while no walker or scan request is
  valid;
* a walker's held row word and its row read ahead equal the shadow's words whenever
  the walker marks them valid;
* the summaries, the cached row, the write-back buffer and every RAM word whose
  summary bit is set equal the shadow, except that a pending fill has yet to reach its
  summary bit and holds the old row in the RAM.

The last two read registers by path, the walker's in one block of the harness and the
row store's in another, so a change of those names touches only these blocks. The
row store property also serves the solver: each step of the check takes the steps
before it as proved, and without it the cost of each step grew about threefold a
cycle beyond the ninth, because the solver had to rebuild the RAM from the whole
history.

The jobs use SMT-based BMC with Bitwuzla from reset. ``bw_formal_bmp`` sends
changes, buy walker searches, scans and summary reads, and ``bw_formal_bmp_two`` adds
the sell walker, which reads the RAM after the buy walker, in place of the scan.
``bw_formal_bmp_reach`` shows what the depth reaches: a change that fills a row while
the last row is written back at cycle 5, a continued search answered in the next
cycle from the row read ahead at cycle 11, and a chain of continued searches that has
left its held row twice by cycle 15. The progress bounds are proved only for
searches and changes whose bound ends within the depth, which are those started by
cycle 5 in ``bw_formal_bmp`` and by cycle 1 in ``bw_formal_bmp_two``. Bounds of 8
and 9 cycles fail with both walkers running, with a sell search that waits for the RAM
behind the buy walker's reads and reads ahead.
The proofs keep the design's 32 words a walker in the record of words with one set
bit. At 16 cycles ``bw_formal_bmp_two`` had not finished step 15 after 35 minutes in
one run, so it is proved to 14.

Engine op arbiter
-----------------

The harness (``bw_formal_arb``) instantiates ``bw_eng_arb`` alone. Its four
requesters (records, the phase unit's UNCROSS ops, uncross ops and indicative ops)
raise requests from free variables and hold each op until it is granted, and an
uncross op keeps its code, which is free. The flagged end (``end_waiting``), the
record op hint (``record_next``), ``uncross_due``, ``enable`` and the output ready are
free in every cycle, so the proof holds for any timing of the phase unit. The harness
counts the UNCROSS ops granted and not yet noticed and sends a notice only for one of
them. It stops offering UNCROSS ops while six are open, which keeps the arbiter's
count within its four bits. The proof states that:

* no light op (export, purge, fence or done) is granted in a cycle in which an end is
  flagged and the record op hint is set;
* while an end is flagged and no uncross is being decided, a light op that is granted
  beside a waiting record op has seen at least 31 record and UNCROSS grants while it
  waited;
* a waiting light op sees at most 31 record grants, and at most 33 record and
  UNCROSS grants.

The concurrent forms of these properties are the assertions of the engine checker in
``dv/sva`` (``a_waiting_end_light_held``, ``a_waiting_end_records_first``,
``a_light_wait_bound`` and ``a_light_turn_bound``), which run in the ``bw_eng`` unit
test and in every top-level run. The job uses property-directed reachability, so the
result holds for every trace. ``bw_formal_arb_reach`` shows that the first two rules
are reached: a light op held beside a waiting record op and a record op granted ahead
of a waiting light op at cycle 2, and a light op owed its turn granted beside a
waiting record op under a flagged end at cycle 33.

The engine checker's bound of seven uncross grants for a waiting record op
(``a_record_wait_bound``) is not among the proved properties. A copy of the job that
asserts it fails at cycle 52 with the flag tied low, so the bound does not follow from
the arbiter alone: after seven uncross grants in an uncross hold, 31 UNCROSS ops of
the phase unit in a row make a waiting light op owed its turn, and it is granted ahead
of the record op as the eighth. Whether the phase unit can send such a run of UNCROSS
ops was not checked, and no simulation has failed the assertion. The order store
proof harnesses tie both new inputs low, because they send no UNCROSS op and have no
phase unit, and the flag only reorders grants, never changes what an op does to the
book.

Planted faults
==============

Every job has a one-line fault, planted in a copy of the RTL or of the reference
book, that must make it fail. The faults are deliberate test bugs, never a switch in
the design. Those of the order store, free-list and allocation jobs are listed in
``formal/ost/faults.tsv``, those of the order-ID jobs in
``formal/oid/faults.tsv``, those of the bitmap jobs in ``formal/bmp/faults.tsv``
(``make formal-faults-bmp``) and those of the arbiter job in ``formal/arb/faults.tsv``
(``make formal-faults-arb``). ``make formal-faults`` applies each one to its own copy
of the sources, runs the job's own script there and fails unless the job ends in
FAIL on an assertion (``FAULT_JOBS`` picks some jobs of the first table). An error
or a time-out counts as a miss. Every fault was run on release 1.1, up to three at
a time, and every fault made its job fail. The faults were not run on release 1.2,
the bitmap faults were run on release 1.3, and the arbiter faults on release 1.4.
The times are process times, the cycle is the first at which the job fails, and the
properties are those that fail there. The
queue proof from reset writes no trace of a failure, because the proof tool's replay
of its failing trace with an SMT solver crashed at this size. Its script sets
``aigsmt none``, so the bounded check's own verdict ends the job, and its failing
assertion was read from the check's output and the model.

.. list-table::
   :header-rows: 1

   * - Job
     - Planted fault
     - Result
   * - ``bw_formal_arb``
     - A light op is granted in a cycle in which a record op may come for a flagged
       end
     - FAIL at cycle 2, the held light op, under 0.1 minutes
   * - ``bw_formal_arb``
     - A light burst that is open when an end is flagged passes a waiting record op
     - FAIL at cycle 3, the owed turn, under 0.1 minutes
   * - ``bw_formal_bmp``
     - The row read ahead misses the engine's changes
     - FAIL at cycle 10, 1.3 minutes
   * - ``bw_formal_bmp``
     - A continued search up skips the tick after the one found
     - FAIL at cycle 9, 0.9 minutes
   * - ``bw_formal_bmp``
     - A row that the engine leaves is never written back
     - FAIL at cycle 4, the row store, under 0.1 minutes
   * - ``bw_formal_bmp_two``
     - The sell walker reads in the same cycle as the buy walker
     - FAIL at cycle 5, the held words, under 0.1 minutes
   * - ``bw_formal_ost_reset``
     - Reset marks handle 0 as handed out
     - FAIL at cycle 8, ``free_ok``, 1.1 minutes
   * - ``bw_formal_ost_add``
     - An add leaves its level's old tail in place
     - FAIL at cycle 14, ``levels_ok``, 4.3 minutes
   * - ``bw_formal_ost_cancel``
     - Removing the tail of a queue leaves the old tail in place
     - FAIL at cycle 15, ``levels_ok``, 4.0 minutes
   * - ``bw_formal_ost_modify_keep``
     - A modify to the same quantity loses its place
     - FAIL at cycle 16, ``orders_ok`` and ``levels_ok``, 5.8 minutes
   * - ``bw_formal_ost_modify_move``
     - A modify of the price keeps its place and its old price
     - FAIL at cycle 17, ``orders_ok``, ``levels_ok`` and ``specials_ok``, 5.7 minutes
   * - ``bw_formal_ost_fill_full``
     - A full fill leaves the order live with nothing left
     - FAIL at cycle 12, ``free_ok``, ``levels_ok`` and ``hash_ok``, 2.6 minutes
   * - ``bw_formal_ost_fill_part``
     - A partial fill takes one from the order whatever its quantity
     - FAIL at cycle 12, ``orders_ok``, 2.8 minutes
   * - ``bw_formal_ost_export``
     - The first export of an iceberg frees the order
     - FAIL at cycle 12, ``free_ok`` and ``specials_ok``, 2.9 minutes
   * - ``bw_formal_ost_purge``
     - A purge leaves its order live
     - FAIL at cycle 12, ``free_ok``, ``specials_ok`` and ``hash_ok``, 2.8 minutes
   * - ``bw_formal_ost_book_run``
     - The reference book leaves a gap in the ranks of a queue after a removal
     - FAIL at cycle 1, the shape's ranks, keys and fields and the shape's heads and
       tails, 0.1 minutes
   * - ``bw_formal_ost_book_record``
     - The reference book places an add whose key is live
     - FAIL at cycle 1, the shape's ranks, keys and fields, 0.1 minutes
   * - ``bw_formal_ost_idle``
     - A quiet free list hands out fresh handles by itself
     - FAIL at cycle 2, the idle check, 0.8 minutes
   * - ``bw_formal_ost``
     - An add leaves its queue total unchanged
     - FAIL at cycle 15, ``count_good``, 7.0 minutes
   * - ``bw_formal_free``
     - A handle given back while the top register is full is lost
     - FAIL at cycle 5, the free count plus the live count, under 0.1 minutes
   * - ``bw_formal_alc``
     - The marginal order is filled in full whatever volume remains
     - FAIL at cycle 16, the buy fills' sum, 0.2 minutes
   * - ``bw_formal_alc_io``
     - The extra volume goes to the side that is not the IO side
     - FAIL at cycle 16, the buy fills' sum, the sell fills' sum and the IO fills' sum,
       0.2 minutes
   * - ``bw_formal_alc_two``
     - The marginal order is filled in full whatever volume remains
     - FAIL at cycle 16, the buy fills' sum, 0.2 minutes
   * - ``bw_formal_oid``
     - The table reports its clear done after the first bucket
     - FAIL at cycle 2, the count check and the watched key's place, 0.8 minutes
   * - ``bw_formal_oid_lookup``
     - A lookup misses a key held in the stash
     - FAIL at cycle 4, the lookup result, 1.0 minutes
   * - ``bw_formal_oid_delete``
     - A delete clears every way of the bucket but the one named
     - FAIL at cycle 3, the end of the op, 1.0 minutes
   * - ``bw_formal_oid_insert``
     - An insert writes its key into the bucket of the other hash
     - FAIL at cycle 8, the end of the op, 1.3 minutes
   * - ``bw_formal_oid_step``
     - An eviction writes the moved key into the free way instead of the victim's
     - FAIL at cycle 3, the chain invariant, 1.0 minutes
   * - ``bw_formal_oid_table``
     - A delete clears every way of the bucket but the one named
     - FAIL at cycle 3, the count check and the location check, 1.0 minutes
   * - ``bw_formal_oid_chain``
     - An eviction writes the moved key into the free way instead of the victim's
     - FAIL at cycle 15, the count check and the location check, 3.8 minutes
   * - ``bw_formal_oid_step``
     - A key moved to the stash is not marked valid
     - FAIL at cycle 4, the end of the op, 1.2 minutes
   * - ``bw_formal_oid_delete``
     - A delete from the stash clears the entry after the one named
     - FAIL at cycle 3, the end of the op, 1.0 minutes

Simulation
==========

Each harness also runs in the simulator as a unit test (``bw_formal_free``,
``bw_formal_oid``, ``bw_formal_alc``, ``bw_formal_ost``, ``bw_formal_ost_queue`` and
``bw_formal_bmp`` under ``dv/unit``),
where a C++ testbench drives random stimulus. The first three testbenches also
check the unit against a reference of their own: the set of live handles, the set
of live keys as each lookup was accepted, and the fills that price-time priority
gives for each random book. The concurrent forms of the properties are checked in
the same runs, the order-ID table's idle and chain invariants among them. The
simulations use the full widths, 16 handles for the free list, 6-bit keys for the
order-ID table and two orders per side for allocation, so they also reach full
tables, displacement chains that end in the stash, and full allocations. The bound
of 60 cycles at two orders per side, export included, is checked there only. The
slowest of 800 random jobs took 53 cycles (``make test-unit-bw_formal_alc``).

The order store harness runs with 8 handles and 4-bit keys at full widths, so adds
also meet a full store and duplicate keys. The testbench sends records in bursts
with pauses between them, so the engine falls quiet often, and starts runs of fills,
purges and exports in the pauses. One case holds the egress ready low more often
than not, one resets the engine in mid traffic, and one sends single ops, each from
a quiet engine with egress ready low for at most one cycle at a time, and times each
to the next quiet cycle as the step proofs count. Each of the seven cases runs
40,000 cycles and fails unless it reaches quiet points, a book with every handle
live and runs, and the run fails unless it commits adds, cancels, fills or purges,
exports, modifies that keep their place, modifies that move and moves back to their
own level. With seed 1 the cases checked the properties at 6,613 to 12,445 quiet
points each, and the run committed 6,143 adds, 1,925 cancels, 4,208 fills and
purges, 1,651 exports, 232 modifies that kept their place and 962 that moved, 119
of them back to their own level (``make test-unit-bw_formal_ost``). The longest
single ops took 12 cycles for an add, a fill, a purge and an export, 15 for a
cancel, 13 for a modify that kept its place or was rejected, 17 for one that moved
and 9 for the first export of an iceberg, within every job's ``BOUND``. Seed 2 gave
the same longest ops. These figures are from the CI run of revision ``a57d757``.

The bitmap harness runs at full widths with 2 instruments, so searches cross
64-tick rows of the 32-row band. The testbench picks ticks near the ends of a few
rows, continues most searches from the tick last found, and runs five cases of 20,000
to 40,000 cycles: busy rows, row edges, no scan, mostly low-priority scans, and a
reset under traffic. Each case fails unless it reaches fills with a write-back,
continued searches, answers in the next cycle and answers that leave the held row.
With seed 1 the cases answered 11,109 to 30,821 searches each, 2,176 to 7,132 of
them in another row than the held one (``make test-unit-bw_formal_bmp``, seeds 1 to
3).

Mutant equivalence
==================

Planted faults are proved harmless in ``dv/mutants/equiv`` (Verification plan,
Planted faults). M20 is a miter job of the bitmap walker.
M28 is a miter job: ``M28.sby`` instantiates ``bw_unx_pick`` and its mutated copy
side by side on the same free inputs from reset and asserts that every output is
equal. It assumes that a job ends only after it has offered a candidate, which
is the pick checker's assertion ``a_candidate_first`` in ``dv/sva``, checked in
every top-level test. PDR proves the miter in about 10 s, and the job fails within
3 cycles when the assumption is left out, because an empty job then reports a volume
of all ones in place of zero.

M87 is a miter job of the same kind: ``M87.sby`` compares ``bw_ost_front`` with its
mutated copy from reset and compares the order-ID request's reserve flag only while
a lookup is requested, because ``bw_oid`` reads the flag only in the compare stage
of a lookup. PDR proves the miter in about 5 minutes, and the job fails at its third
step on a copy that sets the flag on every lookup.
