# Bellwort-AUE

Bellwort-AUE is a call-auction uncrossing engine for a matching ASIC. One instance
keeps the opening, closing and volatility-auction books of 128 instruments, with up
to 32,768 resting orders on 8,192 price levels. At each instrument's end of call it
finds the equilibrium price by the volume, surplus, market-pressure and
reference-price rules, allocates fills in price-time priority, and hands the residual
book on. It is written in Verilog-2005 for ASAP7 at 400 MHz.

This is release 1.4, and the `VERSION` register reads 1.4 (`0x00010004`). It holds
every unit and feature of the requirements' three releases: the end-to-end engine
with limit and market orders and scheduled ends, then modify, icebergs, tiered
ticks, collar extensions, random ends, the hold queue, stash pressure and full
validation, and then indicative publication, counters, interrupts and residual-book
export. It also holds the first item of the requirements' later work: auction kinds
(opening, closing, volatility) with closing-only and imbalance-only orders. A feed
without the new order classes gives the messages of release 1.0.

Release 1.4 mends the residual export and the ends that wait for records where the
level table and the op arbiter set them. An exporting walker's bitmap search keeps up
to eight levels found ahead of its lookups, a walker with three or more level heads
in hand lets the order store's level accesses go first, a record op's level accesses
go ahead of every walker, and the sell walker's first level is read ahead while the
buys export. At the op arbiter, a record op that a reached end waits for passes the
export's light ops. The export keeps one message every 2 cycles for regular then IO
orders, books with market, through and outside queues, and 50 of 53 book shapes, and
misses it for three shapes of mixed level sizes and strides and for a few drawn
books. Ends that wait for records are decided no later than on release 1.2 for the
same input in every round measured but one, which is a cycle later. The messages at
the ports are those of release 1.3. What the block does not yet do, and every target
it misses, is listed in the known issues document.

```
 s_axis (64-bit records)                                          m_axis (128-bit messages)
    |                                                                     ^
    v                                                                     |
 bw_ing --> bw_prc --> bw_ctl --> +------------ bw_eng ------------+ --> bw_egr
 framing    ticks,     phases,    | op arbiter                      |
 CRC        lots,      ends,      | bw_oid  order-ID cuckoo table   |
 sessions   band       hold queue | bw_ost  orders, queues          |
              ^           |       | bw_lvl  levels  bw_bmp  bitmap  |
              |           |       | bw_agg  special queues, totals  |
           bw_csr (APB4)  |       +----^----------^-------^---------+
                          |            | scan     | ind   | walkers, uncross ops
                          +-------> bw_ind <--> bw_unx --> bw_alc
                                    indicative   scan       allocation,
                                    scheduling              export, purge
```

## Features

- 64-bit AXI4-Stream ingress of 64-byte records with CRC-32, framing and field
  checks, 16 sessions with sequence tracking, quarantine and resync.
- Exactly one acknowledgement or reject per record, with the first applicable of 25
  reject codes in the stated check order.
- Four tick-size tiers per instrument, reciprocal tick and lot conversion with an
  exact back-multiply check, a 2,048-tick band around the reference price.
- Phase machine per instrument (closed, call, uncross, extension, handed off,
  closing) with scheduled ends, random ends drawn from a per-instrument LFSR,
  collar extensions, close with purge and reopen.
- A shared 256-record hold queue for instruments that are uncrossing.
- Auction kinds per instrument (opening, closing, volatility), staged for each
  `OPEN`. Closing-only orders take part only in closing auctions. Imbalance-only
  orders rest at in-band levels of their own, never set the price, and fill only
  against the surplus that regular orders leave at the equilibrium. Both classes
  expire at hand-off instead of reaching the residual book.
- Order-ID table as a two-table four-way cuckoo hash with an 8-entry stash; level
  table hashed by instrument and tick so one probe returns both sides.
- Add, cancel and modify of limit and market orders, with icebergs kept at their
  full size in the auction; a lower quantity keeps the order's place, any other
  change loses it.
- One scan per instrument over the four occupancy planes (regular and imbalance-only,
  buy and sell), one distinct price per cycle, with the equilibrium beyond either
  band edge detected from the side totals, and parallel buy and sell allocation
  walkers.
- Each auction result is published as soon as it is decided, also while another
  instrument allocates, exports or purges, with up to 16 decided uncrosses queued
  for allocation. An end's `UNCROSS` op passes other instruments' queued records on
  its way to the book.
- Residual-book export after every hand-off, in priority order, on a channel of its
  own.
- Indicative price, volume and imbalance during the call, published on change with a
  per-instrument minimum interval, from a start-of-scan view of the book.
- 128-bit AXI4-Stream egress of 32-byte messages with per-channel sequence numbers.
- APB4 registers for configuration, commands, counters and interrupts, answered
  from registers with no wait state except for commands; a C header in
  `sw/bw_regs.h`.

## Using it

The interface specification gives what is seen at the ports and registers, and the
microarchitecture document gives the units, their contracts and the budgets (the
files are listed under Documents below). Every size is a parameter of `bw_top`.

### What you need

Every target needs GNU make, bash, awk and g++ with C++17. The tests also need the
simulator, `make lint` Verilator and slang, and `make elab` synthesis. `make
coverage` adds `verilator_coverage` and python3, `make formal` SymbiYosys and Yosys,
and `make mutants` python3, SymbiYosys and eqy. The layout and netlist targets need
OpenROAD-flow-scripts with its ASAP7 platform in `$FLOW_HOME`. The README of
`tools/` names the tool that runs each step and the versions used. `.ci/run`
installs make, g++ and python3 when they are missing and stops when another tool
is. Nothing in your home folder is needed.

### Running the tests

```
make -j3 test
```

Give `-j` the number of cores you can spare. `make test` builds and runs the unit
testbenches, builds the top-level testbench at the layout size and at full size,
runs every line of `dv/top/tests.txt` (test, size, seed) and runs the model test.
`.ci/run`, which runs `make test` with the coverage, formal, mutant, lint and elab
targets side by side, ran on revision `a51030d` of release 1.4 in 51 minutes on
an eight-core machine, with 253 minutes of processor time, most of it in the
full-size runs and the proofs, and every step passed. `make lint` took half a minute
and `make elab` a few seconds.

Every unit test and every top-level run is a make target of its own
(`make test-unit-bw_oid`, `make top-smoke-layout-1`), and each prints one line as
it ends, such as `top smoke layout 1: pass`, and `make` exits with 0 when all of
them pass. A run listed in `dv/known_failures.txt` prints `known failure` and does
not stop the suite, but it fails the suite once it passes, so that the list is kept
current. `make lint` prints `lint <top>: pass` for each shipped file list,
and `make elab` prints `elab bw_top: pass`.

A unit run logs to `build/unit/<unit>/seed-<N>.log` and a top-level run to
`build/top/<size>/<test>-<seed>.log`, with each build's `build.log` beside them. A
failing run prints the last 40 lines of its log. You can run a top-level test by
hand with `build/top/layout/sim +test=smoke +seed=1`.

### Other targets

`make` alone runs `lint`, `test` and `elab`. The others are `make mutants`,
`make coverage`, `make formal`, `make synth` (full size), `make pnr` (layout
size), `make pnr-full` (the largest arrays at full size), `make pnr-top` (the
whole top at the layout size) and `make netlist` (tests on the synthesized netlist
of the whole top).

`make pnr` runs at 16 instruments, 2,048 orders and 1,024 levels, set from the
full-size configuration by parameters of the same RTL. At that size synthesis
gives about 445,000 cells on release 1.4 (`make netlist`), so the flow places and
routes it unit by unit from one configuration and one set of constraints (see the
layout document). The full size is
synthesized and timed by `make synth`, and its largest storage arrays are placed by
`make pnr-full`. Both sizes are defined in `syn/sizes.mk`.

## Measured results

Every figure below was measured on the RTL of revision `a6a882c` by the make target
named beside it, and a row that ran on another revision names it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress `tready` low, 200,000 records, store 75% full, a fifth invalid | at most 2% of cycles | 0.000% of 1,573,012 cycles | `make top-tready-layout-1` |
| Ingress `tready` low, as above, with the auction kinds drawn per instrument and closing-only and imbalance-only orders among the adds | at most 2% of cycles | 0.000% of 1,573,392 cycles | `make top-tready_kinds-layout-1` |
| Ingress `tready` low, as above, with indicatives every 2,000 ns on every instrument | at most 2% of cycles | 0.000% of 1,573,576 cycles (11,452 indicatives), 0.000% of 1,573,024 without indicatives | `make top-tready_ind-layout-1` |
| The same at full size, 24,576 orders resting | at most 2% of cycles | 0.000% of 1,573,644 cycles (12,294 indicatives), 0.000% of 1,572,976 without | `make top-tready_ind-full-1` |
| Ingress `tready` low under the same feed while books of 454 prices end on chains of eight extensions (two books, then one of 908 prices) | at most 2% of cycles | 1.621% of 1,296,876 cycles, longest stretch 818 cycles | `make top-tready_ends-layout-1` |
| The same at full size, four books of 1,000 prices and then one of 2,000 | at most 2% of cycles | missed: 5.779% of 1,492,579 cycles, longest stretch 3,965 cycles (6.913% while all four books end in one cycle) | `make top-tready_ends-full-1` |
| Uncross decision after `time_of_day` reaches the end | L + 64 cycles | auction result's first beat at L + 48 (L = 2), L + 47 (L = 450 and 650) | `make top-latency-layout-1` |
| Uncross decision with indicative scans running, an end during the instrument's own scan among them | L + 64 cycles | auction result's first beat at L + 48 (L = 2, 450, 450, 650) | `make top-latency_ind-layout-1` |
| Uncross decision for an end during another instrument's export or purge of about 2,000 orders | L + 64 cycles | 40 of 40 ends within the budget, worst L + 52 (L = 2: 50 to 54 cycles, L = 450: 498 to 501) | `make top-latency_export-layout-1` |
| Uncross decision for an end during another instrument's allocation of 1,600 fills | L + 64 cycles | 10 of 10 ends within the budget, 52 to 54 cycles for L = 2 (L + 52 at worst) | `make top-probe_alloc_latency-layout-1` |
| Uncross decision for an end during another instrument's allocation of 2,000 reports | L + 64 cycles | 50 cycles for L = 2 (L + 48) | `make top-order_alloc_end-layout-1` |
| Uncross decision for an end while another instrument's held records replay beside a 1,527-order export | L + 64 cycles | 12 of 12 ends within the budget, 49 to 57 cycles for L = 2 (L + 55 at worst), 10 of them inside the replay | `make top-latency_replay-layout-1` |
| Uncross decision for 18 ends during one export, full size, 16 decided uncrosses waiting | L + 64 cycles for each end that meets the condition | 17 of 19 ends held to the budget (18 of L = 2 and the exporting instrument's own of L = 20), worst L + 47; the end that found 16 decided uncrosses waiting and the one behind it published after the last export message | `make top-order_queue_full-full-1` |
| Uncross decision while books of 454 prices (one of 908) end under a full-rate feed of other instruments | L + 64 cycles | missed: each of the 36 ends of 45 that the budget holds publishes at L + 73 to L + 133; L + 47 for one end with no records arriving | `make top-tready_ends-layout-1` |
| The same at full size, books of 1,000 prices (one of 2,000) | L + 64 cycles | missed: each of the 36 ends of 81 that the budget holds publishes at L + 73 to L + 133; L + 47 for one end with no records arriving | `make top-tready_ends-full-1` |
| Uncross decision for an end whose cancel is stamped just below it | L + 64 cycles | missed: L + 83 with nothing else running, L + 88 beside another instrument's export, L + 85 to L + 165 behind a full-rate feed of other instruments (6 ends) | `make top-budget_backlog-layout-1` |
| Uncross decision for an end whose cancel is stamped just below it, during another instrument's export of 600 orders (4 rounds) and with no export | L + 64 cycles, and no later than release 1.2 for the same input | missed: L + 88 in each round beside the export and L + 83 with no export, against L + 88 to L + 89 and L + 83 on release 1.2. No round is later than on release 1.2 | `make top-ends_export-layout-1` |
| Uncross decision for an end behind a full-rate feed of other instruments, with its cancel queued 136 or 40 cycles ahead of the end, 20 to 400 cycles after another book's decision budget (8 rounds a seed) | L + 64 cycles, and no later than release 1.2 for the same input | missed: L + 73 to L + 176 (seed 1), L + 79 to L + 173 (seed 2) and L + 84 to L + 171 (seed 3), against L + 76 to L + 187, L + 79 to L + 183 and L + 83 to L + 180 on release 1.2. One round of seed 3 is a cycle later than on release 1.2 (86 cycles against 85), and the test fails there | `make top-ends_feed-layout-1`, `make top-ends_feed-layout-2`, `make top-ends_feed-layout-3` |
| Uncross decision for a crossing book of 413 prices behind a full-rate feed of other instruments, 20 to 200 cycles after the decision budget of another book of 400 prices (4 rounds) | L + 64 cycles, and no later than release 1.2 for the same input | missed: L + 103 to L + 153, against L + 113 to L + 161 on release 1.2. No round is later than on release 1.2 | `make top-ends_wide-layout-1` |
| The same at full size, the other book of 600 prices | L + 64 cycles, and no later than release 1.2 for the same input | missed: L + 114 to L + 159, against L + 123 to L + 167 on release 1.2. No round is later than on release 1.2 | `make top-ends_wide-full-1` |
| Uncross decision for an extended end during the replay of its own instrument's 256 held records | L + 64 cycles | missed: 5 of 6 ends publish after the replay, 486 to 2,669 cycles after the end; 50 cycles (L = 2) for an end at the last replayed acknowledgement | `make top-budget_own_replay-layout-1` |
| Allocation, egress ready, one deep level a side | one report every 2 cycles | 2.000 (2.001 over all reports) | `make top-alloc_rate-layout-1` |
| Allocation, every order alone on its level | one report every 2 cycles | 2.000 (2.003 over all reports) | `make top-alloc_rate-layout-1` |
| Allocation, four levels of 100 orders a side, both sides moving together | one report every 2 cycles | 2.000 (2.001 over all reports) | `make top-alloc_rate-layout-1` |
| Allocation of the DR-37 book, 150 orders on each regular level and IO-only ticks between the two buy levels | one report every 2 cycles | 2.000 (2.002 over all reports), and 2.000 (2.002) for the same book without its IO orders | `make top-io_alloc_rate-layout-1` |
| Allocation of 300 regular buys, each alone on its level, alternating with 300 IO-only buys | one report every 2 cycles | 2.000 (2.002 over all reports) | `make top-io_alloc_rate-layout-1` |
| Allocation over 24 book shapes (levels of 2 to 8 orders, one side alone on its levels against a deep level, alternating level sizes, icebergs, IO levels, books after an export, a marginal order partly filled, one shape drawn from the seed) | one report every 2 cycles | 2.000 for each of the 24 books at both sizes and seeds (2.003 to 2.009 over all reports) | `make top-alloc_shapes-layout-1`, `make top-alloc_shapes-layout-2`, `make top-alloc_shapes-full-1` |
| Fill ops of the book engine alone, deep levels and every order alone on its level | one every 2 cycles | 1.09 cycles per fill (deep levels), 2.00 sustained and 2.03 overall (alone), both seeds | `make test-unit-bw_eng` (`rate_fill`, `rate_fill_sparse`) |
| Ingress `tready` low while another instrument's 24,000-order book is exported, and then purged by a close | at most 2% of cycles | 0.379% of 486,546 cycles (export), 0.000% of 431,968 cycles (purge) | `make top-export_wait-full-1` |
| Export and purge of that book while the other instrument's records arrive at full rate | none set | export: one message every 17.7 cycles (24,000 orders in 27,429 messages), hand-off 486,544 cycles (1.22 ms at 400 MHz) after the end. Purge: one order every 18.0 cycles, closed 431,966 cycles after the command | `make top-export_wait-full-1` |
| Export of the residual book, egress ready and nothing else running, 20 books | one message every 2 cycles | 2.000 for each of the 20 books at both sizes and seeds (2.000 to 2.007 over all messages) | `make top-export_rate-layout-1`, `make top-export_rate-layout-2`, `make top-export_rate-full-1` |
| Export of the residual book over 53 book shapes (orders alone on their levels with one side much deeper, one order a level 63, 64 and 65 indices apart, two orders a level on every second index, IO, CO and iceberg orders alone on their levels, regular then IO orders on the same or alternate indices, level sizes changing at the turn between the sides, market, through and outside queues ahead of regular and IO orders in threes, levels of 1 to 12 orders among lone orders, icebergs among IO and CO orders, regular and IO levels of several orders at one index, sides of very different lengths, queues with levels behind them, levels at mixed strides across bitmap rows, books at the layout size's level and store limits) | one message every 2 cycles | missed: 2.000 for 50 of the 53 books. Levels of 1 to 5 orders in rotation take 2.019, and IO levels among levels at mixed strides 2.033 (opening auction) and 2.015 (closing auction, beside CO levels), the same at both sizes and seeds (2.000 to 2.129 over all messages) | `make top-export_shapes-layout-1`, `make top-export_shapes-layout-2`, `make top-export_shapes-full-1` |
| Export of the residual book over 19 fixed, 48 drawn and 24 drawn mixed books a seed (market, through, level and outside queues, icebergs, CO and IO orders, drawn level spacing, level sizes and arrival order, and mixed books that may trade with IO and CO levels and queues on both sides) | one message every 2 cycles | missed: 2.000 for 84 of the 91 books on seed 1 and 87 on seed 2. Every fixed book keeps the rate on both seeds. On seed 1, 4 drawn books take 2.007 to 2.035 and 3 mixed books 2.019 to 2.029, and on seed 2 one drawn book takes 2.048 and 3 mixed books 2.009 to 2.022, with 2.000 to 2.138 over all messages | `make top-export_random-layout-1`, `make top-export_random-layout-2` |
| Indicatives of one instrument with 2,040 in-band prices while its own records arrive at full rate (one every 8 cycles), `IND_INTERVAL` 0 | published on change (the requirements give no rate) | 6 or 7 in every window of 20,000 cycles, 78 in 240,024 cycles, none abandoned; `tready` low on 0.000% | `make top-ind_busy-full-1` |
| Add, cancel and modify rate, store 75% full | 6 cycles per op | 4.84 (add), 4.59 (cancel), 5.11 (modify), 5.38 (adds and cancels mixed), 5.41 (a third each), worst round of both seeds | `make test-unit-bw_eng` (`rate_add_cancel`) |
| Record path at the ports as a backlog of 40 records drains, store 75% full | 8 cycles per record for each kind alone, 6 on average for each mix | missed: each kind alone takes 5.00 (add, cancel, lower quantity) to 8.00 (a modify to a free price with both levels holding only that order). The mix of 40% adds, 20% modifies to a new price, 20% that keep it and 20% cancels takes 6.08 to 6.15, and the mix of 50% adds, 30% modifies to a new price and 20% cancels 6.41 to 6.50, at both sizes and seeds | `make top-record_rate-layout-1`, `make top-record_rate-layout-2`, `make top-record_rate-full-1`, `make top-record_rate-full-2` |
| Random end on the model's nanosecond | exact | 1,024 of 1,024 draws exact at a 1 ns step (459 drawn ends fired) and 1,024 of 1,024 at 3 ns (497 fired) | `make top-random_end-full-1`, `make top-random_end-full-2` |
| `m_axis_tvalid` while `rst_n` is low, egress ready, resets of 1 to 3 cycles with a message waiting or cut after its first beat | low in every reset cycle | low in all 61 reset cycles of 30 resets (18, 21 and 22 cycles in the three runs) | `make top-reset_egress-layout-1`, `make top-reset_egress-layout-2`, `make top-reset_egress-full-1` |
| Line and branch coverage of the RTL, unit and top-level tests together | 90% | 99.6% of 958 line points, 99.7% of 1,698 branch points (Verilator's blocks and branch arms); 296 of 296 cover points of the verification plan reached over the 151 runs. CI run of revision `a51030d`, whose RTL is that of `a6a882c` | `make coverage` |
| Planted test bugs caught | 30 of 30, at most 2 waived | 94 in the table: 84 killed, 8 proved equivalent (M16, M20, M28, M37, M76, M87, M95, M100), 2 waived (M27, M82). CI run of revision `a51030d` | `make mutants` |
| Formal proofs (store free list, order-ID table, allocation bound, order store queues, bitmap search, op arbiter, level table grants) | pass | 32 of 32 jobs pass, with step proofs of every order store and order-ID op kind from any quiet book at 4 handles. The allocation, queue-from-reset, order-ID reset and table and the three bitmap jobs are bounded, and the jobs took 68 minutes of processor time in the CI run of revision `a51030d` (see the known issues) | `make formal` |
| Full-size synthesis at 2.5 ns, slow corner | no negative slack | 685,450 cells (145,201 registers), 423 macros, 1.308 mm² with macros. Met with 6 ps to spare by the synthesis layout estimate, while the unbuffered netlist report shows -2.51 ns on macro address fanout | `make synth` |
| Largest full-size arrays placed (order store static fields, order-ID table), slow corner | no negative slack | met, 61.39 ps and 116.25 ps to spare, routed, no DRC, equal to RTL. Revision `b2432e1`, whose RTL of both units is that of releases 1.2 to 1.4 | `make pnr-full` |
| Layout size, unit by unit | routed, no DRC, no negative slack at WC and BC, equal to RTL | 14 of 14 units pass. Least slack 164.24 ps WC setup and 726.23 ps BC setup in allocation, 33.00 ps WC hold in price normalization and 4.21 ps BC hold in the bitmap. The op arbiter ran on `a6a882c` itself. Allocation, the level table, the order store and the register file ran on revision `5eff7fb`, the phase control on `b281b2a` and the bitmap on `8ea025a`, each with the RTL of `a6a882c`. The other 6 units ran on `6f83595` and egress on `7011ccb`, with their RTL of `a6a882c` but for shared definitions that they do not use (a comment for egress) | `make pnr` |
| Whole top at the layout size as one layout run | routed, no DRC, no negative slack at WC and BC, equal to RTL | missed, not run on releases 1.2 to 1.4. Best of two runs, on revision `a90c4bc` (registered APB response, before the auction kinds): 380,805 routed cells, 113 macros, no DRC, equal to RTL, setup met (WC 179.47 ps, BC 570.30 ps), APB outputs meet hold, but hold missed by 11.27 ps (WC, a `time_of_day` input register) and 7.92 ps (BC, `m_axis_tdata[28]`). The second run, on `1246bab` with the auction kinds, missed WC setup by 37.31 ps and BC hold by 126.33 ps. Listed in the known issues | `make pnr-top` |
| Synthesized netlist of the whole top, layout size, against the model | one top-level test passes | `smoke` and a 10,000-record `random` session (9,965 records, 13,336 messages) pass on the 445,095-cell netlist (book monitor and unit checkers left out) | `make netlist` |
| Synthesized netlist started from unknown values | every control output known from the first cycle after reset | known in all 2,000 cycles after a one-cycle reset | `make netlist` |

## Documents

- `doc/interface.rst`: ports, record and message layouts, registers and every outcome.
- `doc/microarchitecture.rst`: units, contracts and budgets.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification_plan.rst`: what is checked where, and the cover points.
- `doc/formal.rst`: the proofs, their sizes and depths.
- `doc/layout.rst`: the layout flow and its results per unit.
- `doc/known_issues.rst`: failing checks, missed targets, features not built and open limits.
- `dv/mutants/mutants.tsv`: the planted test bugs and the test that catches each.
