# Bellwort-AUE

Bellwort-AUE is a call-auction uncrossing engine for a matching ASIC. One instance
keeps the opening, closing and volatility-auction books of 128 instruments, with up
to 32,768 resting orders on 8,192 price levels. At each instrument's end of call it
finds the equilibrium price by the volume, surplus, market-pressure and
reference-price rules, allocates fills in price-time priority, and hands the residual
book on. It is written in Verilog-2005 for ASAP7 at 400 MHz.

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
- Exactly one acknowledgement or reject per record, with the lowest applicable of 22
  reject codes.
- Four tick-size tiers per instrument, reciprocal tick and lot conversion with an
  exact back-multiply check, a 2,048-tick band around the reference price.
- Phase machine per instrument (closed, call, uncross, extension, handed off,
  closing) with scheduled ends, random ends drawn from a per-instrument LFSR,
  collar extensions, close with purge and reopen.
- A shared 256-record hold queue for instruments that are uncrossing.
- Order-ID table as a two-table four-way cuckoo hash with an 8-entry stash; level
  table hashed by instrument and tick so one probe returns both sides.
- Add, cancel and modify of limit and market orders, with icebergs kept at their
  full size in the auction; a lower quantity keeps the order's place, any other
  change loses it.
- One scan per instrument over both bitmaps, one distinct price per cycle, with the
  equilibrium beyond either band edge detected from the side totals, and parallel buy
  and sell allocation walkers.
- Residual-book export after every hand-off, in priority order, on a channel of its
  own.
- Indicative price, volume and imbalance during the call, published on change with a
  per-instrument minimum interval, from a start-of-scan view of the book.
- 128-bit AXI4-Stream egress of 32-byte messages with per-channel sequence numbers.
- APB4 registers for configuration, commands, counters and interrupts; a C header in
  `sw/bw_regs.h`.

## Using it

The interface specification is in `doc/interface.rst`; the microarchitecture, the
unit contracts and the budgets are in `doc/microarchitecture.rst`. Every size is a
parameter of `bw_top`.

The tests run with:

```
make -j"$(nproc)" test
```

Every unit test and every top-level run is a make target of its own
(`make test-unit-bw_oid`, `make top-smoke-layout-1`), so a parallel make runs them
side by side. Each run writes its own log under `build/`, and a failing run prints
the last lines of its log.

Other targets: `make lint`, `make elab`, `make mutants`, `make coverage`,
`make formal`, `make synth` (full size), `make pnr` (layout size) and `make pnr-full`
(the largest arrays at full size). The tools that run each step, and their
versions, are listed in `tools/README.rst`.

`make pnr` runs at 16 instruments, 2,048 orders and 1,024 levels, set from the
full-size configuration by parameters of the same RTL. At that size the block is
about 208,000 cells, so the flow places and routes it unit by unit from one
configuration and one set of constraints (`doc/layout.rst`). The full size is
synthesized and timed by `make synth`, and its largest storage arrays are placed by
`make pnr-full`. Both sizes are defined in `syn/sizes.mk`.

## Measured results

Each figure comes from the make target named beside it, run on this revision.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Ingress `tready` low, 200,000 records, store 75% full, a fifth invalid | at most 2% of cycles | 0.000% of 1,573,012 cycles | `make test-top` (`tready`) |
| Ingress `tready` low, as above, with indicatives every 2,000 ns on every instrument | at most 2% of cycles | 0.000% of 1,573,568 cycles (11,502 indicatives); 0.000% of 1,573,024 without indicatives | `make test-top` (`tready_ind`) |
| The same at full size, 24,576 orders resting | at most 2% of cycles | 0.000% of 1,573,656 cycles (12,417 indicatives); 0.000% of 1,572,976 without | `make test-top` (`tready_ind`, full) |
| Uncross decision with indicative scans running, an end during the instrument's own scan among them | L + 64 cycles | auction result's first beat at L + 47 (L = 2, 450, 450, 650) | `make test-top` (`latency_ind`) |
| Uncross decision after `time_of_day` reaches the end | L + 64 cycles | auction result's first beat at L + 46 to L + 47 (L = 2, 450, 650) | `make test-top` (`latency`) |
| Allocation, egress ready, one deep level a side | one report every 2 cycles | 2.000 | `make test-top` (`alloc_rate`) |
| Allocation, every order alone on its level | one report every 2 cycles | 2.000 | `make test-top` (`alloc_rate`) |
| Ingress `tready` low while another instrument's 24,000-order book is exported, and then purged by a close | at most 2% of cycles | 0.325% of 554,169 cycles (export), 0.000% of 488,080 cycles (purge) | `make test-top` (`export_wait`, full size) |
| Export and purge of that book while the other instrument's records arrive at full rate | none set | export: one message every 20.1 cycles (24,000 orders in 27,429 messages, one order every 23.0), hand-off 554,163 cycles (1.39 ms at 400 MHz) after the end; purge: one order every 20.3 cycles, closed 488,077 cycles after the command | `make test-top` (`export_wait`, full size) |
| Add, cancel and modify rate, store 75% full | 6 cycles per op | 4.89 (add), 4.64 (cancel), 5.06 (modify), 5.46 (a third each), worst round of both seeds | `make test-unit-bw_eng` |
| Random end on the model's nanosecond | exact | 1,024 of 1,024 draws exact at a 1 ns step and 1,024 of 1,024 at 3 ns, 469 and 486 drawn ends fired | `make test-top` (`random_end`, full size) |
| Line and branch coverage of the RTL, unit and top-level tests together | 90% | 99.6% of 802 line points, 99.9% of 1,356 branch points (Verilator's blocks and branch arms) | `make coverage` |
| Planted test bugs caught | 30 of 30, at most 2 waived | 32 drawn: 28 killed, 1 proved equivalent, 2 waived, 1 survivor listed in the known issues (204 s on eight cores) | `make mutants` |
| Formal proofs (store free list, order-ID table, allocation bound) | pass | 6 of 6 jobs pass (218 s, side by side on eight cores) | `make formal` |
| Full-size synthesis at 2.5 ns, slow corner | no negative slack | 480,170 cells (94,237 registers), 1.238 mm² with macros, measured just before the book version was widened to 32 bits; met with 53 ps to spare by the synthesis layout estimate, while the unbuffered netlist report shows -2.50 ns on macro address fanout | `make synth` |
| Largest full-size arrays placed (order store static fields, order-ID table), slow corner | no negative slack | met, 62 ps and 116 ps to spare; routed, no DRC, equal to RTL | `make pnr-full` |
| Layout size, unit by unit | routed, no DRC, no negative slack at WC and BC, equal to RTL | 13 of 14 units pass (the indicative unit added), most run on this revision and some just before the book version was widened; phase control misses BC hold by 0.8 ps after its end pick became a tree (one run); see `doc/layout.rst` | `make pnr` |

## Documents

- `doc/interface.rst`: ports, record and message layouts, registers and every outcome.
- `doc/microarchitecture.rst`: units, contracts and budgets.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification_plan.rst`: what is checked where, and the cover points.
- `doc/formal.rst`: the proofs, their sizes and depths.
- `doc/layout.rst`: the layout flow and its results per unit.
- `doc/known_issues.rst`: failing checks, missed targets, features not built and open limits.
- `dv/mutants/mutants.tsv`: the planted test bugs and the test that catches each.
