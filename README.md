# Bellwort-AUE

Bellwort-AUE is a call-auction uncrossing engine for a matching ASIC. One instance
keeps the opening, closing and volatility-auction books of 128 instruments, with up
to 32,768 resting orders on 8,192 price levels. At each instrument's end of call it
finds the equilibrium price by the volume, surplus, market-pressure and
reference-price rules, allocates fills in price-time priority, and hands the residual
book on. It is written in Verilog-2005 for ASAP7 at 400 MHz.

This is release 1.1, and the `VERSION` register reads 1.1 (`0x00010001`). It holds
every unit and feature of the requirements' three releases: the end-to-end engine
with limit and market orders and scheduled ends, then modify, icebergs, tiered
ticks, collar extensions, random ends, the hold queue, stash pressure and full
validation, and then indicative publication, counters, interrupts and residual-book
export. Release 1.1 adds the first item of the requirements' later work: auction
kinds (opening, closing, volatility) with closing-only and imbalance-only orders. It
also drives every APB output from a register, lets an instrument's `UNCROSS` op pass
other instruments' queued records, and reads a deep level ahead of its first fill. A
feed without the new order classes gives the messages of release 1.0. What the block
does not yet do, and every target it misses, is listed in the known issues document.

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
`make -j3 test` took 49 minutes on an eight-core machine shared with other work (a
load average of about 20), most of it in the full-size runs. `make lint` took half a
minute and `make elab` a few seconds.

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
full-size configuration by parameters of the same RTL. At that size the block is
about 271,000 cells, so the flow places and routes it unit by unit from one
configuration and one set of constraints (see the layout document). The full size is
synthesized and timed by `make synth`, and its largest storage arrays are placed by
`make pnr-full`. Both sizes are defined in `syn/sizes.mk`.

## Measured results

Each figure comes from the make target named beside it. The rows marked 1.1 were
measured on the RTL of release 1.1 or the revision they name. Every other row was
measured on release 1.0 (RTL of revision `8ac8d24`, layout and synthesis on
`1160e7d`) and has not yet been measured again on release 1.1. Release 1.1 adds the
top-level tests of the auction kinds to `make test`, and its `tready`, latency,
allocation rate, coverage, mutant and proof figures come from the test, coverage,
mutant and formal targets, which were run for release 1.1 but whose figures are not
yet collected here.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress `tready` low, 200,000 records, store 75% full, a fifth invalid | at most 2% of cycles | 0.000% of 1,573,012 cycles | `make test-top` (`tready`) |
| Ingress `tready` low, as above, with indicatives every 2,000 ns on every instrument | at most 2% of cycles | 0.000% of 1,573,568 cycles (11,489 indicatives); 0.000% of 1,573,024 without indicatives | `make test-top` (`tready_ind`) |
| The same at full size, 24,576 orders resting | at most 2% of cycles | 0.000% of 1,573,656 cycles (12,417 indicatives); 0.000% of 1,572,976 without | `make test-top` (`tready_ind`, full) |
| Uncross decision after `time_of_day` reaches the end | L + 64 cycles | auction result's first beat at L + 48 (L = 2), L + 47 (L = 450 and 650) | `make test-top` (`latency`) |
| Uncross decision with indicative scans running, an end during the instrument's own scan among them | L + 64 cycles | auction result's first beat at L + 48 (L = 2, 450, 450, 650) | `make test-top` (`latency_ind`) |
| Uncross decision for an end during another instrument's export or purge of about 2,000 orders | L + 64 cycles | 40 of 40 ends within the budget, worst L + 59 (L = 2: 58 to 61 cycles; L = 450: 502 to 507) | `make test-top` (`latency_export`) |
| Uncross decision for an end during another instrument's allocation of 1,600 fills | L + 64 cycles | 10 of 10 ends within the budget, 59 to 61 cycles for L = 2 (L + 59 at worst) | `make test-top` (`probe_alloc_latency`) |
| Uncross decision for an end while another instrument's held records replay beside a 1,527-order export | L + 64 cycles | 1.1: 12 of 12 ends within the budget, 49 to 58 cycles for L = 2 (L + 56 at worst) | `make test-top` (`latency_replay`) |
| Uncross decision for 18 ends during one export, full size, 16 decided uncrosses waiting | L + 64 cycles for each end that meets the condition | 17 ends held to the budget, worst L + 49; the two ends that found the queue full or the scan unit busy published after the export | `make test-top` (`order_queue_full`, full) |
| Allocation, egress ready, one deep level a side | one report every 2 cycles | 1.1 with the level read ahead: 2.000 (2.001 over all reports) | `make test-top` (`alloc_rate`) |
| Allocation, every order alone on its level | one report every 2 cycles | 1.1 with the level read ahead: 2.000 (2.003 over all reports) | `make test-top` (`alloc_rate`) |
| Allocation, four levels of 100 orders a side, both sides moving together | one report every 2 cycles | 1.1 with the level read ahead: 2.000 (2.001 over all reports) | `make test-top` (`alloc_rate`) |
| Allocation of the DR-37 book, 150 orders on each regular level and IO-only ticks between the two buy levels | one report every 2 cycles | 1.1 with the level read ahead: 2.000 (2.002 over all reports); 2.004 before it | `make test-top` (`io_alloc_rate`) |
| Ingress `tready` low while another instrument's 24,000-order book is exported, and then purged by a close | at most 2% of cycles | 0.325% of 554,171 cycles (export), 0.000% of 488,080 cycles (purge) | `make test-top` (`export_wait`, full size) |
| Export and purge of that book while the other instrument's records arrive at full rate | none set | export: one message every 20.1 cycles (24,000 orders in 27,429 messages), hand-off 554,165 cycles (1.39 ms at 400 MHz) after the end; purge: one order every 20.3 cycles, closed 488,077 cycles after the command | `make test-top` (`export_wait`, full size) |
| Indicatives of one instrument with 2,040 in-band prices while its own records arrive at full rate (one every 8 cycles), `IND_INTERVAL` 0 | published on change (the requirements give no rate) | 6 or 7 in every window of 20,000 cycles, 78 in 240,024 cycles, none abandoned; `tready` low on 0.000% | `make test-top` (`ind_busy`, full size) |
| Add, cancel and modify rate, store 75% full | 6 cycles per op | 4.89 (add), 4.59 (cancel), 5.09 (modify), 5.46 (adds and cancels mixed), 5.44 (a third each), worst round of both seeds | `make test-unit-bw_eng` |
| Random end on the model's nanosecond | exact | 1,024 of 1,024 draws exact at a 1 ns step and 1,024 of 1,024 at 3 ns, 455 and 486 drawn ends fired | `make test-top` (`random_end`, full size) |
| Line and branch coverage of the RTL, unit and top-level tests together | 90% | 99.6% of 817 line points, 99.8% of 1,360 branch points (Verilator's blocks and branch arms); 211 of 211 cover points of the verification plan reached over 97 runs | `make coverage` |
| Planted test bugs caught | 30 of 30, at most 2 waived | 35 in the table: 30 killed, 4 proved equivalent (M16, M20, M28, M37), 1 waived (M27) | `make mutants` |
| Formal proofs (store free list, order-ID table, allocation bound, order store queues) | pass | 24 of 24 jobs pass on release 1.1, with step proofs of every order store and order-ID op kind from any quiet book at 4 handles; the allocation, queue-from-reset and order-ID reset and table jobs are bounded, and the jobs take 118 minutes of processor time (see the known issues) | `make formal` |
| Full-size synthesis at 2.5 ns, slow corner | no negative slack | 556,797 cells (112,942 registers), 1.258 mm² with macros; met with 104 ps to spare by the synthesis layout estimate, while the unbuffered netlist report shows -2.69 ns on macro address fanout | `make synth` |
| Largest full-size arrays placed (order store static fields, order-ID table), slow corner | no negative slack | met, 62 ps and 116 ps to spare; routed, no DRC, equal to RTL | `make pnr-full` |
| Layout size, unit by unit | routed, no DRC, no negative slack at WC and BC, equal to RTL | 14 of 14 units pass on release 1.0; least slack 115 ps WC setup (order store) and 2.8 ps BC hold (op arbiter). 1.1: 11 units run again on revision `6f83595` pass, least slack 236.5 ps WC setup (order-ID table) and 6.5 ps BC hold (egress); the order store, op arbiter and allocation were not run again | `make pnr` |
| Whole top at the layout size as one layout run | routed, no DRC, no negative slack at WC and BC, equal to RTL | 1.1, revision `a90c4bc` (registered APB response, before the auction kinds): missed. 380,805 routed cells, 113 macros, no DRC, equal to RTL, setup met (WC 179.5 ps, BC 570.3 ps), APB outputs meet hold, but hold missed by 11.3 ps (WC, a `time_of_day` input register) and 7.9 ps (BC, `m_axis_tdata[28]`). Listed in the known issues | `make pnr-top` |
| Synthesized netlist of the whole top, layout size, against the model | one top-level test passes | `smoke` and a 10,000-record `random` session (9,943 records, 13,727 messages) pass on the 327,458-cell netlist (book monitor and unit checkers left out) | `make netlist` |
| Synthesized netlist started from unknown values | every control output known from the first cycle after reset | known in all 2,000 cycles after a one-cycle reset; initialization done 513 cycles after reset | `make netlist` |

## Documents

- `doc/interface.rst`: ports, record and message layouts, registers and every outcome.
- `doc/microarchitecture.rst`: units, contracts and budgets.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification_plan.rst`: what is checked where, and the cover points.
- `doc/formal.rst`: the proofs, their sizes and depths.
- `doc/layout.rst`: the layout flow and its results per unit.
- `doc/known_issues.rst`: failing checks, missed targets, features not built and open limits.
- `dv/mutants/mutants.tsv`: the planted test bugs and the test that catches each.
