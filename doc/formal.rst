=============
Formal proofs
=============

Four harnesses carry proofs at small sizes: the order store's handle free list
(``bw_ost_free``), the order-ID table (``bw_oid``), allocation (``bw_alc``) and the
order store's price-time queues in the book engine (``bw_eng``). Each
proof has a harness in ``formal/<name>/`` that instantiates the unit, drives its
inputs from free variables, and turns the free variables into legal stimulus itself,
so a requester rule is enforced by gating and not by an assumption on the inputs.
The properties are immediate assertions, because the proof front end takes no
sequences, and the same harness carries each of them a second time as a concurrent
assertion. That second form is compiled only for simulation.

You run every proof with ``make formal``. Each ``.sby`` file is one job and one
make target (``make formal-bw_formal_oid``), so ``make -j formal`` runs them side by
side. ``make formal`` fails when any job does not end in PASS, so an undecided or
bounded-out job counts as a failure. The six jobs other than ``bw_formal_ost``
passed on the revision before the queue proof was added and were not run again
for it. They ran one after another in 58 minutes on an eight-core machine that
other builds kept fully loaded: 3.6 minutes for ``bw_formal_alc``, 18.6 for
``bw_formal_alc_two``, 0.2 for ``bw_formal_free``, 2.3 for ``bw_formal_oid``,
15.3 for ``bw_formal_oid_chain`` and 17.5 for ``bw_formal_oid_table``. An earlier
revision took about seven minutes in all on an unloaded machine. The two allocation
jobs were run again for the allocation head stage, on a machine with a load of
about 20 to 25: ``bw_formal_alc`` passed in 4.5 minutes on the present revision,
and ``bw_formal_alc_two`` in 22 minutes on the revision before the walker hold.
The harness sends no ``UNCROSS`` notice, so that hold never engages in it, and the
job was not run again. The bound holds for an allocation that no other uncross
interrupts: each uncross that starts during it pauses its walker ops until that
uncross's auction op is queued. The allocation jobs were run again for the IO pass,
with the times given under Allocation.

Proofs
======

.. list-table::
   :header-rows: 1

   * - Job
     - Unit and size
     - Engine
     - Depth
     - Result
   * - ``bw_formal_free``
     - ``bw_ost_free``, ``NUM_ORDERS`` = 4
     - PDR
     - unbounded
     - PASS
   * - ``bw_formal_oid``
     - ``bw_oid``, ``OID_BUCKETS`` = 2, from reset
     - BMC
     - 22 cycles
     - PASS
   * - ``bw_formal_oid_table``
     - ``bw_oid``, ``OID_BUCKETS`` = 2, from any consistent idle table
     - BMC
     - 14 cycles
     - PASS
   * - ``bw_formal_oid_chain``
     - ``bw_oid``, ``OID_BUCKETS`` = 2, one insert into any consistent idle table
     - BMC
     - 17 cycles
     - PASS
   * - ``bw_formal_alc``
     - ``bw_alc``, one regular order per side
     - BMC
     - 28 cycles, which covers the allocation and a short export
     - PASS
   * - ``bw_formal_alc_io``
     - ``bw_alc``, one regular and one IO order per side
     - BMC
     - 35 cycles
     - PASS
   * - ``bw_formal_alc_two``
     - ``bw_alc``, two regular orders and one IO order per side
     - BMC
     - 22 cycles
     - PASS
   * - ``bw_formal_ost``
     - ``bw_eng``, 4 handles, one instrument, two prices and the special queues,
       from reset
     - BMC
     - 16 cycles
     - PASS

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
order store learns a new location from the notice first. Deletes name any way or
stash location. One watched key, chosen during reset, carries handle 1 and every
other key handle 0, so the location notices show where the watched key is. The proof
states that:

* a lookup of the watched key finds it exactly while it is live (inserted and not
  deleted at its current location), with handle 1, at the location last reported, and
  never with ``rsp_full``;
* ``stash_used`` never exceeds 8, and a response never comes without a lookup.

A second copy of the key would survive the delete of the first, and the next lookup
would then find the key after its delete, so the first property also rules out
duplicates. The proof narrows the session to 1 bit, the client order ID to 4 bits
and the handle to 2 bits through the width defines. The hash of a narrow key equals
the hash of the same key zero-extended to full width, so the placement is the one of
the full-size table.

Filling both buckets of a key takes eight inserts, and each insert costs a lookup
round trip, so a run from reset reaches no displacement chain within a depth that
the solver can finish. The second job therefore starts from any idle state that a
table can be in: every valid way entry sits in a bucket of its own hash, no key is
held twice in the ways and the stash, every handle follows the watched key, the stash
count matches its valid bits, and the pipeline, the chain and the requester are idle.
Every reachable idle state meets these conditions. From there the first insert can
meet two full buckets and start a displacement chain at once. Because a lookup after
a chain would come too late for the depth, this job also reads the way RAMs and the
stash directly and asserts, whenever no write is under way, that the watched key is
held in exactly one place while it is live, at the location last reported, and
nowhere otherwise. Within 14 cycles an insert can place its key, evict one entry and
move that entry to a free way in its other bucket, and the check then sees the final
table. The third job spends its depth on one insert: it starts from the same
tables, sends the reserving lookup and then only the owed insert, and checks the
same placement invariant for 17 cycles, which covers chains of up to two evictions.
It fails when the second eviction of a chain leaves its entry in place.
Each further eviction takes three cycles, and a chain that runs to its bound of eight
evictions and ends in the stash takes about 31 cycles, so longer chains and the stash
write at the end of a chain are covered by the simulation only. Stash
entries that are already in the starting table are found and deleted within the
proof. The job fails when the chain drops the entry it moves into a free way, so
the check does see the table that a chain leaves.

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
below. The job with one regular order a side passed in 3.3 minutes, and fails at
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

Order store queues
------------------

The harness instantiates the whole book engine (``bw_eng``) with one instrument,
4 handles, 2 buckets in each hash table and 2-bit client order IDs, and drives its
record and uncross op ports itself. Record ops are adds, cancels and modifies with a
free side, type and price, a quantity of 1 to 4 and a displayed quantity of 0 or 1,
on two in-band prices (band indices 1023 and 1024) or in the market queue, so a
modify can keep its place, move within its price or move to the other price or
queue. The engine sees them back to back, as the
phase unit sends them. At a quiet point the harness may instead start a run of
fills. It reads a freely chosen queue by path, where allocation would read it
through the walker ports, fills its first orders in queue order in full and the
last one in part or in full, or purges them, and sends the ``FILL`` or ``PURGE``
ops back to back. It sends no record op while a run is on its way,
because the phase unit holds the records of an uncrossing instrument. The egress
ready is free. The walker and scan ports are idle, and indicative ops are not sent.

The engine keeps levels and totals in a write-back cache (``bw_ost_cache``) and
queues level and bitmap writes (``bw_ost_writes``), so the tables lag the committed
book. The properties are therefore stated at quiet points: every op sent has its
message, the sequencer is idle, no cached level or total is dirty, no write-back,
deferred tail link or queued write is pending, and every pipeline and request queue
of the engine and its tables is empty, including the order-ID table's location
notice, which comes last. A quiet point is checked in every such cycle, so the
first one after an op comes as soon as the op has finished. A separate assertion
states that the pipelines are empty once the engine has been calm for 4 cycles, so
every point at which earlier revisions of the harness checked the book is still a
quiet point. At every quiet point the harness reads the order store, the free list, the level ways,
the special queues of ``bw_agg`` and the order-ID ways and stash by hierarchical
reference, walks each valid queue from its head, and asserts that:

* each queue's links run from its head to its tail over exactly its count of
  orders, with matching previous links, no previous link at the head and no next
  link at the tail (``links_ok``);
* every order in a queue is live and has the queue's side and place, and an order
  on a level has the level's band index and location and a non-zero remaining
  quantity (``orders_ok``);
* every live handle is in exactly one queue and no free handle is in any
  (``once_ok``);
* no two levels share a side and price, no valid level is empty, and the level
  stash is empty, which holds because the ways have room for every level of this
  book (``levels_ok``);
* every live handle has exactly one order-ID entry, at the location the order
  keeps, and no free handle has one (``hash_ok``);
* each queue's quantity equals the sum of its orders' remaining quantities, each
  side's in-band total equals the sum over its levels, and ``orders_live`` equals
  the number of live handles (``count_ok``);
* the free list holds distinct handles below its fresh count, with the top register
  not also on the stack, every valid level sits in a bucket of its own hash on one
  of the two prices, and each clean cached level and total equals the table's copy
  (``state_ok``).

The last property is what a proof starting from any quiet book would have to assume
besides the others. Checking it here shows that every quiet point that the proof
and the simulation reach meets such a start state.

The job is a bounded model check from reset to a depth of 16 cycles
(``make formal-bw_formal_ost``). It took 4.9 minutes of processor time, 1.9 of them
in the solver and the rest in reading and bit-blasting the engine, and 18.6 minutes
of wall time on a machine that other builds kept loaded far beyond its eight cores.
The table clearing ends 3 cycles after reset, and an add sent at once commits at
cycle 11 and reaches the first quiet point with an order live at cycle 15, after the
order-ID location notice at cycle 14. These cycles were read from a cover trace of
the same harness, which is not part of ``make formal``. The depth therefore covers
every single record op from reset, in band or in the market queue, and rejects of
cancels and modifies, but no second op and no fill. The job fails at cycle 15 when
the level table places a new level in the bucket of the other hash table, which
only ``state_ok`` sees after one op. Each further cycle costs minutes. In a run to
20 cycles under a heavier load, cycle 16 alone took the solver 3.7 minutes, and
cycle 17 had not finished after another 8 minutes. By the same timing a fill needs
a depth of about 27 cycles from reset (an add, a quiet point, the run and the next
quiet point), which is out of reach of this job.

No unbounded engine was run on this job, because the model holds about 120,000
variables per cycle, with every RAM of the engine as registers. A version of the
harness that starts from any quiet book meeting every property above, out of reset,
was built and run outside the repository to decide whether one op from such a book
keeps the properties. It did not decide the first cycle after the start, in which
no op has arrived yet. abc's BMC ran 10 minutes on its first version without
finding a spurious failure (a table response register left free) that yices then
found in 3 minutes, and yices ran 5 minutes on the corrected version without an
answer. The likely cause is that the solver has to show that the queue walk over an
unchanged book gives the same result, which is costly at the bit level. That job
is therefore not part of ``make formal``, and longer sequences, fills, purges,
modifies of a resting order, back pressure and full tables rest on the simulation
of the same harness below.
The proof front end turns the local variables of a function in the level table
into latches, and one of them ends up driving ``s1_stash_sell_index_reg`` beside
its register. The script deletes that latch. The register only carries the index
of a level found in the stash, and the stash stays empty at this size, which the
proof checks.

Simulation
==========

Each harness also runs in the simulator as a unit test (``bw_formal_free``,
``bw_formal_oid``, ``bw_formal_alc`` and ``bw_formal_ost`` under ``dv/unit``),
where a C++ testbench drives random stimulus. The first three testbenches also
check the unit against a reference of their own: the set of live handles, the set
of live keys as each lookup was accepted, and the fills that price-time priority
gives for each random book. The concurrent forms of the properties are checked in
the same runs. The simulations use the full widths, 16
handles for the free list, 6-bit keys for the order-ID table and two orders per side
for allocation, so they also reach full tables, displacement chains that end in the
stash, and full allocations. The bound of 60 cycles at two orders per side, export
included, is checked there only. The slowest of 800 random jobs took 53 cycles
(``make test-unit-bw_formal_alc``).

The queue harness runs with 8 handles and 4-bit keys, so adds also meet a full
store and duplicate keys. The testbench sends records in bursts with pauses between
them, so the engine falls quiet often, starts runs of fills in the pauses, and
holds the egress ready low in one case and resets the engine in mid-traffic in
another. Each of the six cases runs 40,000 cycles and fails unless it reaches quiet
points, a book with every handle live and runs of fills, and the run fails unless
it commits adds, cancels, fills or purges, modifies that keep their place, modifies
that move and moves back to their own level. With seed 1 the cases checked the
properties at 10,275 to 13,870 quiet points each, 4,447 to 8,438 of them with every
handle live, and the run committed 3,734 adds, 1,953 cancels, 2,108 fills and
purges in 1,349 runs, 326 modifies that kept their place and 829 that moved, 233 of
them back to their own level (``make test-unit-bw_formal_ost``). Every case of the
same run fails when the removal of the last order of a queue leaves the old tail
in place, and every case fails, ``state_ok`` among the properties, when the level
table places new levels in the bucket of the other hash table.

Mutant equivalence
==================

Planted faults are proved harmless in ``dv/mutants/equiv`` (Verification plan,
Planted faults). M20 is a partitioned equivalence check of the bitmap walker.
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
