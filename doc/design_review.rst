=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
worked only from the requirements and the plan. Each finding below came with a
failing case. A second review of the plan added DR-14 to DR-18, and a review of the
plan's later changes (the test for an equilibrium beyond the band, the start view of
indicative scans and the residual export) added DR-19 to DR-23. DR-24 was found by
working a busy instrument through the start view. A review of the release's last
changes (the light-op bursts of the op arbiter, the band-indexed start view and the
time of day sample registers) by a reviewer who had no part in them added DR-25 to
DR-28. Two reviews of the allocation head stage and its job queue, by reviewers who
had no part in them, added DR-29 to DR-36. The auction kinds and the closing-only
and imbalance-only orders of release 1.1 were reviewed before their design by a
reviewer with no part in them, who worked books with IO orders through the scan and
the allocation, and added DR-37 to DR-40. A reviewer with no part in it worked
cases through the arbiter's window around an uncross, the change made for the
auction result behind a presented export op, and added DR-41 to DR-45. Another
reviewer with no part in it worked cases through the ``UNCROSS`` lane and the order
store's slot that replaced much of that window, and added DR-46 to DR-51.
Probes of release 1.1 found DR-52 to DR-55. A reviewer with no part in their fix
worked cases through its plan and its RTL (the level read ahead for every walker op,
a victim buffer per side and the held previous-link write) and added DR-56 to DR-60.
Reviewers with no part in the bitmap walker's continued searches and its row read
ahead worked cases through their RTL and the microarchitecture's bitmap section, and
added DR-61 to DR-65. Traces of the export books and the ends that missed their
figures on release 1.3 found DR-66 to DR-71. A reviewer with no part in the fix worked
cases through the walkers' new windows, the level table's grant order and the
arbiter's rule for a reached end after their first version, found no functional fault,
and added DR-72 to DR-74. The last round of the fix and the proofs of the arbiter
added DR-75 and DR-76.
The covering column names the unit test case (``make test-unit-<unit>``), the top-level
test (``make test-top``, listed in ``dv/top/tests.txt``) or the proof job (``make
formal``) that exercises the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-01
     - The residual export read a level and its head order before the walkers' fills
       had committed, so a just-filled order was exported and its handle freed twice.
     - high
     - Scan, allocation and export each start only after a fence behind the previous
       phase has committed. The walkers read each order's next link before issuing
       its op.
     - ``bw_alc``: ``dr01_walker_reads_ahead_of_its_fills``,
       ``dr01_purge_reads_ahead_of_its_purges``; top: ``close_live``, ``random``
   * - DR-02
     - A passive sell beyond the band was rejected, although it belongs in the
       residual book.
     - high
     - Passive orders beyond the band rest in an outside queue, can be cancelled, are
       skipped by the scan and the walkers, and are purged on close.
     - top: ``close_live`` (outside orders on both sides accepted, resting and
       purged), ``random``; ``bw_alc``: purge order case
   * - DR-03
     - Fills and level updates were separate ops, so a level's aggregate disagreed
       with its orders while another instrument's add committed between them.
     - medium
     - Every op that changes an order updates its level, bitmap bit and totals in the
       same op.
     - ``bw_eng``: ``dr03_fill_level_removal``
   * - DR-04
     - Through-band buys were filled in arrival order with no rule against in-band
       orders.
     - medium
     - Through orders rank ahead of every in-band order of their side (see DR-16).
     - ``bw_alc``: ``dr04_through_orders_before_in_band``; top: ``through_edge``
   * - DR-05
     - An indicative scan read a book that changed under it and published figures
       that matched no book state.
     - medium
     - The scan reads the book as it stood at its start: totals are latched, and a
       change to the scanned instrument at a tick the scan has not yet read saves the
       old level first, in a buffer the scan reads in place of the RAM. Indicative
       messages are engine ops and carry the book version of their view.
     - top: ``ind_race``, ``ind_figures``; ``bw_ind`` unit test
   * - DR-06
     - A record stamped at its first beat before the end was still arriving when the
       end fired, and missed its auction.
     - high
     - Records are stamped at their last beat. An end fires once no record stamped
       below it is still between ingress and phase control.
     - ``bw_ctl``: ``dr06_stamp_front_one_before_at_after_end``; ``bw_ing``: stamp
       cases; top: ``cancel_at_end``
   * - DR-07
     - A cancel naming another instrument skipped the hold queue and unlinked an order
       the walker was allocating.
     - high
     - A cancel whose instrument differs from the order's own is rejected as unknown.
     - ``bw_eng``: ``dr07_cancel_wrong_instrument``
   * - DR-08
     - Buy and sell levels of one price sat in different buckets, so the scan needed
       two probes per price.
     - high
     - The level bucket is hashed from instrument and tick, so one probe returns both
       sides.
     - ``bw_unx``: one probe per candidate, ascending, one per cycle; top:
       ``latency``
   * - DR-09
     - Sweeping a single-port instrument table to find due ends took 127 cycles and
       drew a random end twice.
     - high
     - Phases, ends and pending bits are in flops and every end is compared each
       cycle.
     - ``bw_ctl``: ``dr09_end_by_time``, 128 ends in one cycle; top:
       ``same_end_all``
   * - DR-10
     - Comparing the whole book after every record took far longer than the CI aim.
     - medium
     - A monitor on the RAM wrappers' write ports rebuilds the stored book, compares
       the entries written for each record with the model's changes, and compares the
       whole book every few thousand records and at the end of each session.
     - top: ``feed`` and ``random`` runs with the book monitor
   * - DR-11
     - Closing left orders and bits in place, and reopening with a new reference
       reinterpreted old bits.
     - high
     - Close purges the book and reads as closed only after the purge. The reference
       changes only while closed.
     - ``bw_ctl``: ``dr11_commands_closed_call_close_reopen``; top: ``close_live``,
       ``reopen``
   * - DR-12
     - A close command reaching phase control during an uncross overtook held records
       or was lost when the hold queue was full.
     - high
     - A command joins its instrument's hold list in a slot of its own that never
       counts toward the queue's capacity.
     - ``bw_ctl``: ``dr12_close_meets_held_records_dr11_reopen``; top:
       ``close_held``
   * - DR-13
     - Two adds in flight both saw one free handle, or one free stash entry.
     - high
     - Ops commit one at a time. An add takes its handle in its own commit after
       checking that one is free, and holds the order-ID table's only reservation
       from its lookup to its insert, so no second add can take the same handle or
       stash entry.
     - ``bw_eng``: ``dr13_back_to_back``, ``store_full``, ``id_table_full``
   * - DR-14
     - A buy through the band and a passive sell beyond the same edge cross outside the
       band. The scan sees only the in-band candidates, trades there, and hands off a
       residual book that is still crossed.
     - high
     - The scan tests the in-band winner against the market and through totals at
       each edge (see DR-20 and DR-23), and a breach beyond the band is handled as a
       collar breach.
     - top: ``beyond_band``, ``beyond_edges``; ``bw_unx`` beyond-band cases
   * - DR-15
     - Records held during an indicative scan missed the auction their stamps placed
       them in, and the hold could overflow during a long scan.
     - high
     - Records are never held for an indicative scan, which reads a start view of the
       book instead. An uncross preempts a running indicative scan.
     - top: ``ind_end_inflight``, ``latency_ind``, ``tready_ind``
   * - DR-16
     - A through buy at a better price received less than an earlier buy on the edge
       tick, because the two were merged by arrival.
     - high
     - Through orders rank ahead of the edge tick and every other in-band order. A
       trading auction fills every through order completely (the beyond-band test
       guarantees it, and a bound assertion checks it), so their rank among
       themselves never decides a fill.
     - ``bw_alc``: ``dr04_through_orders_before_in_band``; top: ``through_edge``,
       ``random`` with the through-fill assertion
   * - DR-17
     - At 8,192 live levels in 2 x 2,048 four-way buckets, about one new level in 800
       found both buckets and the stash full and was rejected.
     - medium
     - The level table has 2 x 4,096 buckets at full size. With 200,000 creations at
       the level limit the churn test saw no capacity reject and a stash peak of one
       entry; the old size, run beside it, rejected one new level in 273 to 309.
     - ``bw_lvl``: ``full: churn at the level limit``, ``old size: churn at the level
       limit``
   * - DR-18
     - Closing an instrument with 24,576 orders blocked every other instrument for
       about 49,000 cycles, because the purge ran as one engine operation.
     - high
     - The purge runs as one op per order from the allocation unit, interleaved with
       other instruments' records through the op arbiter, and the closing
       instrument's records are rejected from the close onward. The arbiter lets
       purge and export ops in as bursts of up to eight while no record waits, so a
       record waits behind at most seven of them.
     - top: ``close_held``, ``close_large`` (1,600 purges while 300 records of
       another instrument are acknowledged), ``export_wait`` (full size: records of
       another instrument at full rate through a 24,000-order export and purge);
       ``bw_eng``: ``arbiter_light_burst``
   * - DR-19
     - Collar [1000, 1050], a buy of 100 at 1100 and a sell of 100 at 1080, so the
       equilibrium 1080 is outside the collar. The book was exported after the
       extension notice, a cancel during the extension found no order, and the next
       end found an empty book instead of trading 100 at 1080.
     - high
     - The residual export runs only on a path to hand-off (a trade, no cross, no
       trade after the last extension), never after an extension notice.
     - top: ``extension_trade``, ``export_outcomes``; ``bw_alc`` export cases
   * - DR-20
     - A through buy of 100 at index 2147 and a passive sell of 100 at 2097 beyond
       the top edge, nothing else. The in-band volume is zero, so the book was
       reported as not crossing and handed off crossed.
     - high
     - A side with nothing executable in the band but an order resting beyond its
       edge, facing market or through orders on the other side, is treated as a
       breach on that side. The interface specification states that this is exact
       with market orders and conservative when only through orders face it.
     - top: ``beyond_zero``; ``bw_unx`` zero-supply cases
   * - DR-21
     - A residual message must carry the session, client order ID, price, remaining
       and displayed quantity and a stamp, 33 bytes in all, but the common header
       leaves room for 23.
     - medium
     - The stamp is dropped, because the export order gives priority. Every order
       gives one residual message, and an iceberg a second one with its displayed
       quantity, so an order costs 2 egress cycles and an iceberg 4.
     - top: ``export_mix``, ``iceberg``; ``bw_alc`` export rate
   * - DR-22
     - An indicative scan was running when a close that was already in flight
       purged the instrument's two levels. The scan then published the figures of
       its start view after the closed state message, and could land in the next
       call.
     - medium
     - A phase change abandons the scan, and an indicative op checks the instrument's
       phase epoch at commit and is dropped when the instrument has left the phase
       in which the scan started.
     - top: ``ind_phase_race``
   * - DR-23
     - Through buys of 10 at 2053 and 50 at 2078 against an in-band sell of 40. A
       model over all limits picks 2078 and reports that price and an index that does
       not fit 11 bits, which the RTL cannot know.
     - medium
     - A breach beyond the band reports the edge index with a beyond-band flag, price
       0 and the volume the engine knows (the total supply or demand), never a price
       beyond the band.
     - top: ``beyond_through``; ``bw_unx`` two-through-buys case
   * - DR-24
     - One instrument in its call with 1,000 levels a side and a full-rate stream of
       adds, cancels and modifies over them. Worked by hand, a scan takes about 2,100
       cycles and meets about 260 records, which change about 130 to 150 distinct
       levels ahead of the scan. The 16-entry start view overflowed in every scan, so
       the instrument never published (``ind_busy`` saw no indicative in 240,024
       cycles and 128 abandons in 20,000).
     - high
     - The start view keeps an entry for every band index of both sides (two
       2,048-entry RAMs and saved marks in flops), so changes to the book never
       abandon a scan.
     - ``bw_unx_ind``: ``a deep book changing at many levels keeps its start view``;
       top: ``ind_busy``, ``ind_race``, ``ind_abandon``
   * - DR-25
     - A scan's winner at index 1,030 whose buy level was emptied and created again
       while the scan ran. The specification said the scan is abandoned, but the
       price re-read finds the new level and the scan publishes.
     - medium
     - The specification now states the rule as built: the scan is abandoned only
       when the re-read finds no level at the tick, because the price is the tick's
       price either way.
     - top: ``ind_recreate`` (the cancel and re-add swept across a running scan one
       cycle per run, 288 runs whose re-read found the re-created level)
   * - DR-26
     - A random-end draw during a running indicative scan. The draw's state message
       moved the phase epoch and abandoned the scan, which the specification did not
       allow, since the phase stays the same.
     - medium
     - The specification now states that a draw's state message abandons a running
       scan, which stays due, and drops an indicative not yet published.
     - top: ``ind_draw`` (the end swept across a running scan one cycle per run, 445
       draws that abandoned a scan)
   * - DR-27
     - An end fires while another instrument's residual export runs. Its ``UNCROSS``
       op can wait behind the rest of a burst of eight light ops, which the trigger
       budget did not count. The test written for the case showed more: the end is
       not answered until the whole export or purge is over.
     - high
     - Allocation now publishes each decision from a head stage while another
       instrument allocates, exports or purges, and queues up to 16 decided jobs.
       The arbiter lets a waiting ``UNCROSS`` op end a light-op burst, and
       allocation holds its walker ops from an ``UNCROSS`` notice to that uncross's
       auction op. The specification's ordering rules changed with it.
     - top: ``latency_export``, ``order_alloc_end``, ``order_queue_full``
   * - DR-28
     - The latency figures of the documents predated the time of day sample register,
       which adds one cycle from the end to the result.
     - low
     - The figures were measured again on this revision.
     - top: ``latency``, ``latency_ind``
   * - DR-29
     - The allocation proof jobs did not list the new head stage's file, so
       ``make formal`` failed to elaborate the allocation bound.
     - high
     - The proof file lists name it, and the bound was derived again for the head
       stage (first fence within 25 cycles of the decision).
     - ``make formal`` (``bw_formal_alc``, ``bw_formal_alc_two``)
   * - DR-30
     - With decisions queued, the next job's execution reports came before the state
       message that ends the previous uncross, which the specification then forbade.
       Phase control sends that message on the ``DONE`` notice while allocation
       already runs the next job, as the previous design did.
     - medium
     - The specification now states the built rule: state messages that end jobs come
       in job order, each after its own job's messages, and their place among later
       jobs' messages is free. The scoreboard checks exactly that.
     - top: ``random`` (layout seeds 1 and 2), ``random_hold``
   * - DR-31
     - An end during another instrument's export of about 2,000 orders published its
       auction result up to L + 96 cycles after the end. The ``UNCROSS`` op waited
       behind a light-op burst, and both it and the auction op waited for export ops
       the engine had already taken.
     - high
     - The arbiter change and the walker hold of DR-27 and DR-34. The worst of 40
       ends is L + 56 on release 1.1 (``make top-latency_export-layout-1``).
     - top: ``latency_export``; unit: ``bw_alc`` cases ``decision_during_export`` and
       ``seventeen_decisions_behind_export``
   * - DR-32
     - An export or purge op that allocation's op queue already presents to the
       engine stays ahead of the auction op, and while records keep the arbiter busy
       it gets one grant in 32, so the result can come later than L + 64.
     - medium
     - Found by reading. Fixed with the ``UNCROSS`` lane of DR-41, which the
       arbiter grants ahead of record ops. No record op is admitted behind the
       ``UNCROSS`` op, so the auction op and the allocation op presented ahead of
       it find no record op in their way (Engine ops in the microarchitecture
       document).
     - top: ``latency_replay`` (an export, another instrument's replay at full
       rate and a third instrument's end, 12 ends within L + 64)
   * - DR-33
     - The allocation checker did not assert that a purge waits for decided uncrosses,
       that ``busy`` covers queued jobs, or a progress bound on the head stage.
     - low
     - The first two are asserted, and so is the walker hold (no walker op while it
       holds). The head stage has no progress bound of its own; a stuck head stage
       stops the top-level tests at their cycle watchdog.
     - ``dv/sva/bw_alc_checker.sv`` in every ``bw_alc`` unit and top-level run
   * - DR-34
     - An end during another instrument's allocation of 1,600 fills published its
       auction result 65 to 68 cycles after the end for L = 2 (6 of 10 ends above
       L + 64), because the hold covered only export and purge ops. A second
       uncross that started before the first one's auction op ended the hold early.
     - high
     - The hold now covers every walker op, fills included, and a counter of
       ``UNCROSS`` notices not yet answered by a head op keeps it for every uncross
       that starts. The same ends take 52 to 54 cycles on release 1.1
       (``make top-probe_alloc_latency-layout-1``).
     - top: ``probe_alloc_latency``, ``probe_hold_pair``; mutant M38 (hold removed)
   * - DR-35
     - The engine unit test never sends an ``UNCROSS`` op on the record input, so the
       arbiter's rule that such an op ends a light burst, and its assertion, are not
       reached there. Undoing the rule is caught only by the top-level latency test.
     - low
     - ``UNCROSS`` ops now have an input of their own, and the engine unit test sends
       them there among records and bursts of light ops.
     - unit: ``bw_eng`` cases ``arbiter_uncross_record`` and ``uncross_passes_store``;
       top: ``latency_export``
   * - DR-36
     - The walker hold pauses a running allocation, export or purge for the whole
       scan of every uncross that starts during it, about L + 35 cycles each, so a
       wide book (L near 2,000) ending during an export holds it for about 2,000
       cycles.
     - low
     - Stated in the microarchitecture document; the export has no rate target
       under other traffic.
     - top: ``latency_export`` (on release 1.1 the export's end moves 280 cycles for
       ten ends of L = 2, ``make top-latency_export-layout-1``)
   * - DR-37
     - The book holds regular buys of 500 at band indices 2000 and 1030 against a
       regular sell of 600 at 1030, and an IO buy of one lot on each index from
       1031 to 1999. If both classes shared one bitmap bit, the buy walker would
       probe the 969 ticks that hold only IO levels between its first and second
       fill, giving 3 reports in about 975 cycles where one every 2 is required.
     - high
     - Each class and side has an occupancy plane of its own, with its own summary.
       The scan reads the union of the four planes, and a walker searches only the
       plane of its class, so ticks of the other class are never visited.
     - top: ``io_alloc_rate`` (the same book with 150 orders on each regular level:
       the IO-only ticks cost nothing, and with the level read ahead the move
       between the two deep buy levels costs nothing either, 2.000 cycles per
       report; an alternating book of regular and IO levels, 2.000),
       ``random_kinds``, ``feed_kinds``; the book monitor compares all four planes
   * - DR-38
     - A CO add in an opening auction whose client order ID is live on its session.
       Code order gives ``DUPLICATE_ID`` (18), while the class is refused first with
       a code above 22. A full order store, order-ID table or hold queue gives the
       same disagreement.
     - medium
     - The interface specification gives the check order explicitly. Codes 23 to 25
       are checked after ``HOLD_FULL`` and ahead of ``MODIFY_CHANGE``, the only
       departure from code order, at the phase check or, for a held record, at its
       replay.
     - top: ``class_refusals`` (the class code ahead of a duplicate and an unknown
       ID, a changed class, a full order-ID table and a full order store, and the CO
       adds past a full hold queue refused with ``HOLD_FULL``), ``class_book``
       (held records checked against the kind an ``OPEN`` ahead of them set),
       ``feed_kinds``
   * - DR-39
     - With only one free byte in the indicative message, the extra volume could not
       be published without changing a field, and the model and the design would
       have chosen different encodings.
     - medium
     - An indicative carries p0, V and the remaining imbalance in the fields it
       already has, and leaves the extra volume out.
     - top: ``ind_kinds`` (ten books checked against the model and by hand, and
       again after changes to IO orders alone); every indicative of the tests with
       IO orders is checked against the model
   * - DR-40
     - A book of 4,096 price levels, each with one regular and one IO order, uses
       8,192 level entries. The next add at a new price is then refused with
       ``LEVEL_TABLE_FULL`` although only 4,096 price levels are live, half of the
       8,192 that are required.
     - medium
     - ``NUM_LEVELS`` counts price levels (instrument, side, band index) of either
       class, and the level table's ways stay at most half full.
     - top: ``io_levels_full`` at the layout size (1,024 price levels of two levels
       each accepted, ``LEVELS_LIVE`` reads 1,024, a new price level of either class
       refused, a regular level beside a live IO level accepted) and at full size
       (8,192)
   * - DR-41
     - Another instrument's held records replay at full rate (an add and a cancel
       of one key, about 7 cycles per op) while a third instrument exports. An end
       with L = 2 finds up to eight record ops and one owed light op ahead of its
       ``UNCROSS`` op, about 63 cycles to its commit against about 10 when idle,
       so its result comes near L + 100 even with the auction op granted at once.
     - high
     - Phase control sends ``UNCROSS`` ops on a lane of their own, which the arbiter
       grants ahead of record ops, and takes no new event while its op FIFO could
       stall it. The order store lets an ``UNCROSS`` op pass the queued and next
       ops of other instruments (Engine ops in the microarchitecture document). The
       worst of the twelve ends is now L + 56. An end behind its own instrument's
       replayed records still waits for them, and is listed in the known issues.
     - top: ``latency_replay``; unit: ``bw_eng`` case ``uncross_passes_store``
   * - DR-42
     - With records held for a whole scan, an end with L = 800 lets a full-rate
       feed fill the record path, and the next end (L = 2) finds seven record ops
       ahead of its ``UNCROSS`` op, about L + 80.
     - high
     - The next end's ``UNCROSS`` op passes those record ops, as for DR-41. Records
       still wait from the ``UNCROSS`` grant until the auction op's grant, which is
       listed in the known issues with DR-43. The end itself still fires late under a
       full-rate feed (DR-46).
     - top: ``tready_ends`` (listed as a known failure)
   * - DR-43
     - Records stop for L + 35 to L + 65 cycles per end, so a chain of 256
       extensions of a book with L = 2,048 holds ingress for about 500,000 cycles,
       and 18 such ends use the 2% ``tready`` budget of a 200,000-record run.
     - medium
     - Not fixed in this release. ``export_wait`` (one end with L near 2,000)
       keeps ``tready`` low on 0.3% of its cycles, and ``tready_ends`` runs chains
       of ends of books of 454 to 2,000 prices under a full-rate feed. Listed in
       the known issues.
     - top: ``export_wait`` (full size), ``tready_ends`` (listed as a known
       failure)
   * - DR-44
     - Before an ``UNCROSS`` notice a ``FILL`` and another instrument's ``UNCROSS``
       wait at once, and two rules of the window each grant one of them.
     - low
     - The microarchitecture document, section Engine ops, states one order for
       the window, and the engine checker asserts the record and light-op bounds.
     - unit: ``bw_eng``; top: ``latency_replay``, ``latency_export``
   * - DR-45
     - An end with egress held low for 200 cycles, or two ends in one cycle of which
       the first scanned has L = 500, cannot meet L + 64 although the budget's
       stated conditions hold.
     - low
     - The budget in the interface specification now also requires egress ready
       and no other uncross whose end came earlier or in the same cycle still
       undecided.
     - top: ``latency``, ``same_end_two``
   * - DR-46
     - Under a full-rate feed of other instruments' records, a book of L = 454 that
       ends alone fires its end 29 to 36 cycles after ``time_of_day`` reaches it (3
       with no feed), because an end fires only once every record stamped below it
       has passed the phase check, whatever its instrument, and ingress and price
       normalization take about 30 cycles from a record's last beat to that check.
       Behind another book's scan the fire comes 67 to 83 cycles late. The result
       misses L + 64 although the budget's conditions hold.
     - high
     - Not fixed in this release. An end could fire once no outstanding record of
       its own instrument is stamped below it, since other instruments' messages
       interleave freely with an uncross, which changes the specification's rule
       for the fire. Listed in the known issues.
     - top: ``tready_ends`` (listed as a known failure)
   * - DR-47
     - A cancel of X stamped one below X's end, behind a full record path of other
       instruments' records. The end fires after the cancel's phase check, the lane
       waits for the cancel and every op ahead of it, and the order store refuses to
       let the ``UNCROSS`` op pass the cancel, so the result comes at about L + 100.
     - high
     - Not fixed in this release. Record messages keep their arrival order, so the
       ops ahead of X's cancel cannot be passed. Bounding the path ahead of a due
       end (taking no new token once an end is near) is left open. Listed in the
       known issues.
     - top: ``budget_backlog`` (listed as a known failure)
   * - DR-48
     - During another instrument's export under a full-rate feed, a light op owed its
       one grant in 32 is granted just before a lane ``UNCROSS`` op and costs a whole
       order store op, about 21 cycles over the idle path, so the result comes at
       about L + 67.
     - medium
     - A waiting lane ``UNCROSS`` op goes once ahead of a light op owed its turn,
       and the light op takes the next grant, so its bound becomes 33 record and
       lane grants (Engine ops in the microarchitecture document). The engine
       checker asserts the new bound.
     - unit: ``bw_eng`` case ``arbiter_lane_when_owed``
   * - DR-49
     - A reject of a record for an unknown instrument whose low bits equal X, pushed
       just before X's end, is taken for an op of X by the lane's and the slot's
       marks, and holds X's ``UNCROSS`` op behind every op ahead of it.
     - medium
     - The phase unit's op FIFO marks every ``ACK``, and every ``REJECT`` whose raw
       instrument is outside the instrument table, as an op of no instrument when it
       is pushed. The lane's and the order store slot's searches for the
       instrument's own ops leave such ops out, and the slot may pass them.
     - unit: ``bw_ctl`` case ``aliasing_reject_before_lane``
   * - DR-50
     - X extends with a short extension while 256 of its records were held, and its
       next end is reached during the replay of its hold list. The end cannot fire
       until the list has replayed, about 1,700 to 3,300 cycles, and the budget's
       conditions do not exclude the case.
     - medium
     - Not fixed. Those records are stamped below the end and belong to the auction,
       so the wait is inherent. The budget in the interface specification does not yet exclude such an
       end. Listed in the known issues.
     - top: ``budget_own_replay`` (listed as a known failure)
   * - DR-51
     - Inside the uncross window, seven uncross grants in a row and then 31 lane
       ``UNCROSS`` grants while a light op waits let a record op go ahead of a
       waiting ``UNCROSS`` op and of the owed light op. It needs 32 or more ends at
       one nanosecond during an export.
     - low
     - A record op is no longer granted while a lane ``UNCROSS`` op waits. A light
       grant made while a lane op waits counts as part of the lane's share, which
       records already wait behind, so the record bound of seven uncross grants
       still holds.
     - unit: ``bw_eng`` case ``arbiter_lane_after_streak``
   * - DR-52
     - 40 buy and 40 sell levels of three orders each, with both walkers reaching
       their next levels after the same fill. The buy side's first fill at its new
       level replaced a dirty cache entry and filled the one victim buffer, so the
       sell side's first fill, a cycle later, dropped its read-ahead entry, read the
       level again and waited for both write-backs: 3.010 cycles per report against 2.
     - medium
     - Each side has a victim buffer of its own, and a read-ahead entry that finds its
       side's buffer busy serves as the op's level read and is taken once the buffer
       has drained, with no read sent.
     - top: ``alloc_shapes``
   * - DR-53
     - Sells alone on their levels against one deep buy level, after an export freed
       their handles. A fill that committed in its read cycle and wrote the previous
       link of the next order in its queue kept the chained fill behind it from
       reading its own previous link, so an order alone on its level was not removed
       without a read: 3.037 cycles per report.
     - medium
     - A previous-link write that meets a read is held for a cycle in a one-entry
       buffer beside the link RAM, and a read of the handle being written takes the
       held value, so the chained op knows its previous link in its read cycle.
     - top: ``alloc_shapes``
   * - DR-54
     - A residual export of 240 orders on levels of two orders each. Export ops
       carried no level, so every level's first export op missed the cache and read
       the level in its read cycle: 2.995 cycles per message against 2. Expiries,
       icebergs' pairs and purges did the same, and a read ahead started only as an
       op entered the order store came too late for a short level.
     - medium
     - Export and purge ops carry the order's level and read-ahead flag as fills do,
       and the order store requests the read ahead while the op is presented at its
       input.
     - top: ``export_rate``
   * - DR-55
     - An acknowledgement waits at egress with ``m_axis_tready`` low, then ``rst_n``
       is low for a cycle while ``m_axis_tready`` is high. ``m_axis_tvalid`` came
       from a register that the reset clears only at the edge, so the sink took a
       beat at the edge that reset the block and held an orphan first beat.
     - medium
     - ``m_axis_tvalid`` is gated with ``rst_n``. The stream checker asserts valid low
       in every reset cycle, and the testbench counts a beat offered in reset as an
       error.
     - top: ``reset_egress``, ``apb_reset``
   * - DR-56
     - The plan kept two read-ahead entries a side and replaced the oldest. At the
       start of an export of two-order levels, three levels of one side stand
       between the order store's input and the read cycle (the count left out the
       next-op stage), so the entry that the next op needed was replaced and the op
       read its level in its read cycle.
     - medium
     - Three entries a side in a ring. A request that finds the side's oldest entry
       still live waits and asks again, because the older levels are reached first.
     - top: ``export_rate``
   * - DR-57
     - The plan held only the previous-link write of the cycle in which an op chains.
       Three sells on one level filled completely and then a ``FENCE``: the second
       sell commits in the cycle that drains the buffer and writes the third sell's
       previous link, so the link RAM would take two writes in one cycle.
     - high
     - Every previous-link write that meets a read or a held write goes through the
       buffer, which a later write refills. The book engine checker checks every
       previous link that the engine reads against the last one written to that handle.
     - top: ``alloc_shapes``; bound checker of ``bw_eng``
   * - DR-58
     - Export of 240 orders, each alone on its level: 2.021 to 2.031 cycles per
       message with a level at every band index, and 2.126 with one at every third.
       Each export op and its walker's read of the next order take the order RAMs for
       2 cycles in every 2, and the walker's bitmap search loses cycles where it
       crosses into the next row of the bitmap, which nothing wins back.
     - medium
     - A continued search is answered in the next cycle from the held row or from the
       next non-empty row, which the walker reads ahead (DR-63). A cached row is
       written back only when a plane that the engine changed still holds a bit, and
       the last bit of a word that a walker read with one set bit is cleared in the
       summary alone, so a level alone in its row costs the bitmap RAM one access
       (DR-64). The books of orders alone on their levels on one side give 2.000
       (``make top-export_rate-layout-1``).
     - top: ``export_rate``, ``export_shapes`` (listed as a known failure for books
       of other shapes)
   * - DR-59
     - Three cases behind one read ahead in flight per side, ranked last on the level
       port: two-order export levels at 2.021, a closing auction's export of regular,
       CO and IO orders at 2.132, and 100 buy levels of two orders against 200 sells
       alone at 2.097, where walker lookups, a victim write-back and a queued removal
       took the port first so the answer came in the op's read cycle.
     - medium
     - Each read-ahead entry may have a read in flight, tagged with its entry, and the
       oldest wanted read ahead goes ahead of a victim write-back unless an op's read
       or probe waits for that write-back.
     - top: ``export_rate``, ``alloc_shapes``
   * - DR-60
     - The order store synthesizes to 43,814 cells at the layout size, past the 40,000
       at which a block may be laid out unit by unit.
     - low
     - It is laid out whole, as the scan and phase control units are, and its layout
       closes (see the layout document).
     - ``make pnr UNITS=bw_ost``
   * - DR-61
     - A set in a row that another plane keeps from being empty waits for its fill,
       and in the same cycle a walker continues a search up past its held row in the
       plane of the set. The summary bit of the new level was not yet set, so the
       search answered from the row read ahead beyond it, or found nothing when no
       row lay beyond, and missed the new bit.
     - high
     - The unit flags each walker whose instrument has a fill pending in the walker's
       own plane (``summary_stale``), and a flagged continued search leaves the fast
       path and evaluates a cycle later, once the fill has reached the summary.
     - unit: ``bw_bmp``, "a set waiting for its fill, then a continued search past
       the held row" and "a set waiting for its fill, then a continued search with no
       row beyond"
   * - DR-62
     - Buys at band indices 5 and 200 only. A search down from 255 finds 200 and reads
       row 0 ahead, then a search up from 201 starts in the held row. It found no bit
       above 200 and took row 0's lowest bit, 5, because an empty summary also
       selects row 0, which matched the row read ahead.
     - high
     - The row read ahead is used only when the summary holds a row beyond the start
       row in the search direction.
     - unit: ``bw_bmp``, "a search up from the held row after a search down read row
       0 ahead"
   * - DR-63
     - Continued searches through one level in each row took 3 to 4 cycles a level
       against 2. The row read ahead was requested only once the walker was idle
       after its answer, so it was late for the next search, and a search that
       crossed the row edge read its start row again.
     - medium
     - A continued search starts from the held row and is answered in the next cycle
       from that row or the row read ahead. A search that the fast path cannot answer
       waits for the row read ahead and is answered in the cycle its data arrives.
       The read-ahead decision is taken a cycle early and registered, for the row
       beyond the one being promoted or beyond the held one.
     - unit: ``bw_bmp``, "continued searches through one level per row"; top:
       ``export_shapes``
   * - DR-64
     - Levels one to a row, each cleared a few cycles after a continued search found
       it: the engine's clears were accepted every 2.85 to 2.92 cycles, because each
       level cost three accesses of the single-port bitmap RAM (the walker's read
       ahead, the clear's fill and the write-back of the engine's last row).
     - medium
     - A cached row is written back on eviction only when a plane that the engine
       changed still holds a bit (``cache_dirty_reg``). The unit keeps the last 16
       plane words that a walker read with exactly one set bit, and a clear of that
       bit in a row that is not cached clears only the summary bit, with no RAM
       access.
     - unit: ``bw_bmp``, "continued searches with each level cleared behind them";
       top: ``export_shapes`` (the books of levels 64 apart)
   * - DR-65
     - The microarchitecture's bitmap section gave the walker's latencies before the
       continued searches and the row read ahead, and lacked the rules for an engine
       change beside a new search, the write-back of changed planes and the clear in
       the summary alone.
     - low
     - The section gives the continued searches' timing and the engine's rules.
     - none (document)
   * - DR-66
     - Regular then IO orders alone on the same 60 indices a side, exported with
       egress ready: gaps of 4 and 3 cycles after messages 52 and 55, 2.016 cycles per
       message. Each message costs the level table a walker lookup and an engine
       removal, so the table has no spare cycle. The IO plane's first search starts
       afresh and takes 7 cycles, the table idles for 3, and the walker then refills
       its window with 10 lookups in a row while the order store's four queued
       removals wait, so its commits stop.
     - medium
     - The walker's bitmap search keeps up to 8 levels found ahead of its lookups,
       and a separate window of 8 heads queued or looked up gates the lookups. A walker
       that holds 3 or more heads raises ``lvl_req_low`` and ranks below the engine at
       the level table.
     - top: ``export_shapes`` (the books of regular then IO orders, and the book with
       market, through and outside queues ahead of them); proof: ``bw_formal_lvl``
   * - DR-67
     - Drawn export books of levels of one to four orders a few indices apart: 44 of
       the 59 gaps of ``export_random`` come where the order store's write-back or
       level read ahead is refused while a walker with 5 to 8 levels in hand takes the
       table, and the next op waits 1 to 5 cycles for its level.
     - medium
     - As DR-66, the walker with heads in hand lets the engine go first.
     - top: ``export_random``
   * - DR-68
     - An end of two orders whose cancel is stamped 3 ns below it, during another
       instrument's export of 600 orders: the cancel reaches the op arbiter just after
       it opened a burst of light ops and waits up to 7 export grants, so the result
       comes 90 to 104 cycles after the end, against 89 to 90 on release 1.2, whose
       slower export left the arbiter without export ops more often.
     - medium
     - Phase control flags an end whose time has come (``end_waiting``). While the
       flag is set no light burst runs or opens, and no light op is granted in a
       cycle in which phase control may push a record op (``record_next``).
     - top: ``ends_export``; proof: ``bw_formal_arb``
   * - DR-69
     - At the start of an export both walkers fill their windows with 26 lookups in a
       row while records stamped below another instrument's end are still in the
       engine. Those records' level reads are refused for 26 cycles against 6 to 13 on
       release 1.2, so the end behind them is decided 9 to 21 cycles later
       (``budget_backlog``) and the worst wide end of ``tready_ends`` 10 cycles later.
     - medium
     - While an add, cancel or modify is in the sequencer and wants the level table,
       the order store raises a registered urgent flag, and its accesses go ahead of
       every walker. A record op's order read raises the flag a cycle early.
     - top: ``ends_feed``, ``ends_wide``, ``budget_backlog``, ``tready_ends``
   * - DR-70
     - The first sell op after the buys of an export asks for its level read ahead
       only when it is presented. The read waits behind up to four queued buy writes
       and comes 2 cycles late, which leaves a gap at the turn between the sides.
     - medium
     - While the buys go first, allocation names the waiting sell walker's first
       level of several orders, and the order store reads it ahead in a cycle with no
       sell op presented.
     - top: ``export_shapes``, ``export_random``; bound checker of ``bw_alc``
   * - DR-71
     - With a walker ranked below the engine, the walker's ready at the level table
       depends on the order store's request logic, a combinational path through
       three units into the walker's FIFO pop and counters.
     - medium
     - The order store tells the level table from a register that it wants the port
       (``eng_req_wanted``), and the table ranks the engine by that flag. A flag
       raised for a request that has gone costs one idle cycle.
     - ``make pnr UNITS=bw_lvl``, ``make synth``; bound checker of ``bw_eng``
   * - DR-72
     - ``ends_export`` with the walker priority and the arbiter rule together: 92,
       89, 92 and 90 cycles against release 1.2's 90, 90, 90 and 91, while the arbiter
       rule alone gave 89, 89, 89 and 91. The cancel is acknowledged 57 cycles after
       the end against 54.
     - medium
     - The record op's order read raises the order store's wanted and urgent flags a
       cycle before its level read (DR-69).
     - top: ``ends_export``
   * - DR-73
     - With the walker ranked low from 4 heads, books that met the rate on release 1.3
       slow down: drawn books at 2.010 to 2.029 and levels of 1, 2, 1, 3, 1, 4, 1 and 5
       orders in rotation at 2.019 against 2.005.
     - medium
     - The walker ranks low from 3 heads, which gave the fewest misses of the
       thresholds tried. The books that still miss are listed in the known issues.
     - top: ``export_random``, ``export_shapes``
   * - DR-74
     - The microarchitecture still gave the old grant order of the level table, the
       storage units' rule that walkers rank above the engine, and one window of 8
       levels for the export walker.
     - low
     - The sections give the grant order with the engine's flags and the walkers'
       low flags, and the walker's two windows.
     - none (document)
   * - DR-75
     - Behind a full-rate feed, an end 400 cycles after a 600-price book's budget, with
       its cancel queued 136 cycles before it: its ``UNCROSS`` op leaves its lane a
       cycle after the arbiter gave a free grant to an export op, and then waits about
       4 cycles until the order store takes that op. A first version of the fix, which
       left every free grant empty while an end waited, hung ``ends_feed`` and
       ``ends_wide`` until the testbench watchdog fired, because an end can wait for
       another instrument's export op.
     - high
     - While an end waits and no uncross is being decided, the arbiter leaves the
       first three free grants after each record grant empty instead of giving them to
       a light op that is not owed its turn, and no more.
     - top: ``ends_feed``; proof: ``bw_formal_arb`` (its third planted fault removes
       the bound)
   * - DR-76
     - The arbiter proof with free requesters found the wait of a record op behind
       uncross grants exceeding seven when 31 ``UNCROSS`` ops in a row make a light op
       owed its turn, which phase control can send when many ends come in one cycle.
     - low
     - The bound holds in the engine, because a notice comes only after the order
       store has taken the op and the arbiter's enable is ``init_done``. The
       microarchitecture states that condition, and a proof job models it.
     - proof: ``bw_formal_arb_record``
