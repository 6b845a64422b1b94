======
Layout
======

The layout flow takes Bellwort-AUE through synthesis, placement, routing and an
equivalence check at the layout size: 16 instruments, 2,048 orders, 1,024 levels,
512 order-ID buckets and 512 level buckets, set from the same RTL by parameters.
The whole block synthesizes to 445,095 cells at that size (``make netlist``), far
past the 40,000 cells that one run of the flow is meant to take, so every unit is
placed and routed as its own top from one configuration and one set of
constraints. The whole top is also run as one unit, apart from ``make pnr``
(section Whole top).

You run the flow with::

   make pnr

or for some units only::

   make pnr UNITS="bw_egr bw_csr bw_ing"

``PNR_JOBS`` sets how many units run at once (2 by default) and ``NUM_CORES`` how
many cores each unit's flow takes (all by default). Every result stays in
``build/pnr/<unit>/``. The run ends with one table and a line of the form
``N passed, M failed``, and it exits non-zero when any unit fails. The tools that
run each step are listed in the README of the ``tools`` folder.

Flow
====

.. list-table::
   :header-rows: 1

   * - Step
     - Files
     - What it does
   * - Synthesis
     - ``tools/synth_unit.tcl``
     - Elaborates the unit at the chosen size with the RAM wrappers mapped to the
       ASAP7 fakeram and fakeregfile macros, writes the RTL reference for the
       equivalence check, and synthesizes against the slow corner
   * - Place and route
     - ``syn/config.mk``, ``syn/unit.sdc``
     - The stock OpenROAD flow scripts take the netlist as ``SYNTH_NETLIST_FILES``
       and run floorplan, placement, clock tree, global and detailed routing,
       fill and extraction
   * - Corner report
     - ``syn/unit_report.tcl``
     - Reads the routed design with its extracted parasitics and reports setup and
       hold slack at the WC and BC corners, and counts signal nets that have two
       or more pins and no wire
   * - Equivalence
     - ``tools/eq_unit.sh``
     - Proves the routed netlist equal to the RTL reference, with the macros
       compared at their pins
   * - Table
     - ``syn/pnr_table.py``
     - Collects the figures of each unit and decides pass or fail

A unit passes when every step exits 0, the router reports no DRC violation, no
net is left unrouted, all four slacks are zero or positive, and the equivalence
checker proves the two netlists equal. A report that is missing, or a figure that
cannot be read from it, fails the unit.

The equivalence check compares the two designs from the end of a two-cycle reset
(``rst_n`` low), because every control register of the design is reset and no
behaviour before the first reset is specified. Where the reference holds an
unknown value (a read past the end of an array, for example a RAM tile row that
does not exist), the netlist may take any value there.

Constraints
===========

``syn/unit.sdc`` is written in OpenROAD's SDC commands. It keeps the clock and the
port budgets of the block constraints and applies them to the ports of every unit,
as if each neighbour launched and captured in a register.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,500 ps (400 MHz)
   * - Setup uncertainty
     - 50 ps
   * - Hold uncertainty
     - 20 ps
   * - Port clock ``clk_io`` (virtual)
     - 2,500 ps, source latency 150 ps
   * - Input delay, every input but ``clk``
     - 600 ps maximum, 50 ps minimum, against ``clk_io``
   * - Output delay, every output
     - 600 ps maximum, 50 ps minimum, against ``clk_io``
   * - Output load
     - 2 fF

The hold uncertainty is smaller than the setup uncertainty because a hold check
compares one clock edge with itself, so the cycle-to-cycle jitter in the setup
figure does not apply.

The ports are timed against a virtual clock because the registers of the
neighbouring unit sit behind a clock tree of their own. Against an ideal port
clock, an input had to be padded by the whole insertion delay of the unit's tree
(180 ps to 450 ps in the units with macros) before its first register, and that
padding then cost setup on the same ports. The 150 ps source latency is about the
insertion delay of the smaller units' trees. It makes the input setup budget and
the output hold budget 150 ps tighter than an ideal clock would, and the input hold
and output setup budgets as much looser.

Layout settings
===============

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - ``asap7``, RVT cells
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), both timed for
       setup and hold
   * - Core utilization
     - 40 %, except 5 % for ``bw_eng_arb``, whose 1,803 pins need a longer die edge
   * - Placement density
     - 0.55
   * - Macro halo
     - 2 um
   * - Hold repair margin
     - 10 ps, 30 ps for ``bw_ctl``
   * - Clock tree skew limit
     - 40 ps (an option of the router, in ``tools/pnr_unit.mk``)
   * - Register file offsets
     - Each ``fakeregfile_128x64`` is moved after macro placement to a fixed
       offset against the track grid (``syn/macro_offsets.tcl``)

The phase control takes a larger hold repair margin. With 10 ps, detailed routing
moved some of its paths that repair had left just inside the margin, and the
routed unit missed BC hold by 0.8 ps. With 30 ps it keeps 15.11 ps at BC and still
has 512.33 ps of WC setup slack (revision ``b281b2a``).

The skew limit matters in the units with macros. With the router's default limit
of a tenth of the period, the trees of ``bw_ost`` and ``bw_prc`` left about 200 ps
between the macro clock pins and the registers, and hold repair ran out of its
buffer allowance.

The register file offsets matter in ``bw_unx``, whose band-indexed start view keeps
four 2,048-entry level tables (regular and IO, buy and sell) in 64
``fakeregfile_128x64`` macros. Their signal pins
lie on M4 at the macro edge, 24 nm from the ends of the macro's own M4 supply
straps. Where the macro placer left them, detailed routing kept between 1,825 and
2,002 M4 spacing violations in each of its first 13 iterations, and in the twelfth
between 79 and 215 at the pins of each of 16 macros and at most 11 at any other. A
macro that fails on all its pins or on almost none points at the access pattern
that the router chooses by the macro's orientation and its offset against the M3
and M5 tracks. The offsets in ``syn/macro_offsets.tcl`` are those of macros that
routed clean in that run, taken modulo 144 nm, the common period of the M3 and M5
tracks. Each macro moves by 72 nm at most, and with the offsets the unit routes
with no violation after six iterations. Of the units, only ``bw_unx`` holds
register files. The whole top holds the same 64.

Results
=======

Every unit below was run by ``make pnr`` and passed: no DRC violation, every net
routed, positive setup and hold slack at both corners, and the routed netlist
proved equal to the RTL. Synthesized cells are counted before placement. Routed
cells include the buffers that placement, the clock tree and timing repair add,
and leave out tap and fill cells. Slack is the worst over the unit.

Every row was measured on the RTL of revision ``1160e7d``, in one run of ``make
pnr`` with the register file offsets (40 minutes with two cores of a loaded
machine, one unit at a time).

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - Macros
     - Cell and macro area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted nets
     - Equivalence
   * - ``bw_egr``
     - 7,186
     - 7,914
     - 0
     - 1,158
     - 1146
     - 59
     - 1475
     - 7
     - 0
     - 0
     - equal
   * - ``bw_csr``
     - 12,259
     - 14,231
     - 0
     - 1,861
     - 588
     - 48
     - 1061
     - 11
     - 0
     - 0
     - equal
   * - ``bw_ing``
     - 20,589
     - 22,396
     - 0
     - 3,256
     - 601
     - 42
     - 1192
     - 16
     - 0
     - 0
     - equal
   * - ``bw_eng_arb``
     - 1,879
     - 3,791
     - 0
     - 444
     - 925
     - 66
     - 1091
     - 3
     - 0
     - 0
     - equal
   * - ``bw_agg``
     - 5,418
     - 8,381
     - 4
     - 7,334
     - 1041
     - 71
     - 1148
     - 21
     - 0
     - 0
     - equal
   * - ``bw_alc``
     - 20,213
     - 22,422
     - 0
     - 3,263
     - 365
     - 28
     - 869
     - 14
     - 0
     - 0
     - equal
   * - ``bw_bmp``
     - 16,277
     - 17,864
     - 4
     - 15,726
     - 655
     - 71
     - 965
     - 13
     - 0
     - 0
     - equal
   * - ``bw_unx``
     - 74,288
     - 90,802
     - 32
     - 21,426
     - 480
     - 42
     - 935
     - 8
     - 0
     - 0
     - equal
   * - ``bw_ind``
     - 23,708
     - 26,040
     - 0
     - 3,759
     - 353
     - 44
     - 1038
     - 10
     - 0
     - 0
     - equal
   * - ``bw_oid``
     - 8,574
     - 13,117
     - 24
     - 83,518
     - 237
     - 45
     - 1032
     - 10
     - 0
     - 0
     - equal
   * - ``bw_lvl``
     - 10,144
     - 15,084
     - 24
     - 83,562
     - 904
     - 56
     - 1157
     - 15
     - 0
     - 0
     - equal
   * - ``bw_ost``
     - 31,619
     - 53,016
     - 11
     - 44,244
     - 115
     - 45
     - 681
     - 9
     - 0
     - 0
     - equal
   * - ``bw_prc``
     - 47,693
     - 62,014
     - 4
     - 14,971
     - 389
     - 33
     - 1138
     - 7
     - 0
     - 0
     - equal
   * - ``bw_ctl``
     - 58,586
     - 83,645
     - 10
     - 44,706
     - 482
     - 69
     - 1209
     - 17
     - 0
     - 0
     - equal

Full size
=========

The full size (128 instruments, 32,768 orders, 8,192 levels, 8,192 order-ID
buckets and 4,096 level buckets) is synthesized whole by ``make synth``, but it is
far too large to place. Its largest storage arrays are placed and timed instead,
as units of their own, with the configuration and constraints of the layout
size::

   make pnr-full

This is ``make pnr SIZE=full``, and its results stay in ``build/pnr-full/<unit>/``.
Both sizes are defined once, in ``syn/sizes.mk``, which the Makefile, the layout
flow and the synthesis of ``make synth`` read.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Macros
   * - ``bw_ram_sp``
     - The order store's static order fields (price, tick, place, type, side,
       instrument, client order ID and session), 32,768 words of 154 bits, the
       widest of its six arrays, through the RAM wrapper alone
     - 64 (16 rows of 4 ``fakeram7_2048x39``)
   * - ``bw_oid``
     - The order-ID table with its eight ways of 8,192 buckets of 84 bits, and
       its lookup, insert and displacement logic
     - 96 (8 ways of 4 rows of 3 ``fakeram7_2048x39``)

Both units pass on the RTL of revision ``1160e7d`` (``make pnr-full``, 8 minutes
with two cores of a loaded machine, one unit at a time):

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - Macros
     - Cell and macro area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted nets
     - Equivalence
   * - ``bw_ram_sp``
     - 1,207
     - 14,074
     - 64
     - 219,308
     - 62
     - 141
     - 918
     - 105
     - 0
     - 0
     - equal
   * - ``bw_oid``
     - 10,360
     - 25,497
     - 96
     - 330,142
     - 116
     - 51
     - 875
     - 12
     - 0
     - 0
     - equal

The worst WC setup path of ``bw_ram_sp`` runs from the address input to the
address pin of a macro in a far row. Past the 600 ps input budget, the address
takes about 1.1 ns of buffers and wire to reach all 64 macros, and hold repair adds
about 1.0 ns of delay cells on the same path because the macros' clock arrives
about 580 ps after the port clock. The path meets 2.5 ns with 62 ps to spare, so
the address, control and write data need no register stage inside the macro
tiles at this size. The read data leave through the row multiplexer with more than
300 ps to spare against the 600 ps output budget. In ``bw_oid`` the worst path
is a port-to-register path (``rst_n`` to ``s1_location_reg``) padded for hold in
the same way; the paths through the ways' macros have more slack.

The negative slack that ``make synth`` reports on the fanout of macro address nets
comes from timing the netlist before placement, with no buffer on nets that reach up
to 64 macro pins. Placement buffers those nets, and the placed arrays above meet
timing.

Runs of releases 1.1 to 1.4
===========================

The unit table above was measured on release 1.0, and the table below gives each
unit's latest run. For release 1.1, ``make pnr
UNITS="bw_ing bw_prc bw_lvl bw_agg bw_bmp bw_ind bw_oid bw_unx bw_ctl"`` was run on
revision ``6f83595``, and all nine units pass: every net routed, no DRC violation,
no negative slack at WC or BC, and each routed netlist equal to its RTL. The phase
control and the op arbiter were placed on revision ``8cb0d15`` (``make pnr
UNITS="bw_ctl bw_eng_arb"``). On release 1.2 the RTL of these ten units is that of
the revisions they were placed on, but for shared definitions of op fields that they
do not use.

Release 1.2 changes four units. The order store (its read-ahead entries, a victim
buffer per side and the held previous-link write) was placed on revision
``ba9d32c`` and allocation on ``3826f49`` (``make pnr UNITS=bw_ost``, 4 to 5
minutes with three cores, and ``make pnr UNITS=bw_alc``, 2 minutes). Egress, whose
``m_axis_tvalid`` is now gated with ``rst_n``, was placed on ``7011ccb``, and the
register file on ``f29e7aa`` (``make pnr UNITS=bw_egr`` and ``make pnr
UNITS=bw_csr``, under 2 minutes each). Each of these units' RTL is that of the
release revision ``a57d757``, and all four pass in the same way. The order store
grows past 40,000 synthesized cells on this release and is laid out whole (see Units
not run as a whole).

Release 1.3 changes three units: the bitmap (the walkers' row read ahead and continued
searches, the write-back of changed planes only and the record of words with one set
bit), allocation (the export's deeper window of levels in flight and its order store
reads at most every other cycle) and the register file (the ``VERSION`` value).
Allocation and the register file were placed on revision ``5e3e1dd`` and the bitmap on
``fd4b3ec`` (``make pnr UNITS="bw_alc bw_csr"``, about a minute with two cores, and
``make pnr UNITS=bw_bmp``, 5 minutes on a loaded machine). Each of these units' RTL is that of
the release revision, and all three pass in the same way. The bitmap grows from 25,520
to 37,256 synthesized cells at this size, most of it the 64 words of the record and
their comparators. Its least slack, 4.21 ps BC hold, is the smallest of any unit.

Release 1.4 changes six units. The phase control now flags an end that time has
reached while its UNCROSS op has not left the lane (``end_waiting``) and the first
cycle of a token at its execute stage (``record_next``), and the op arbiter holds
back light ops on these two signals so that the record ops such an end waits for
pass them. While an end waits, the arbiter also leaves the first three free grants
after each record grant empty rather than give them to a light op that is not owed
its turn (Microarchitecture, Engine ops). The phase control was placed on revision
``b281b2a`` (``make pnr UNITS="bw_eng_arb bw_ctl"``, 6 minutes with three cores of a
loaded machine, one unit at a time, 5 of them for the phase control). The arbiter was
placed again on revision ``a6a882c``, which holds the empty grants (``make pnr
UNITS=bw_eng_arb``, under a minute with two cores).

The level table now ranks the engine's requests by two flags of the order store
(``eng_req_wanted`` and ``eng_req_urgent``) and each walker's lookups by a flag of
its own (``req_low``), which allocation raises while the walker holds heads to spare
(Microarchitecture, Level table). Allocation also names the waiting sell
walker's first level to the order store (``ahead_hint_valid`` with the level's
location, key and class), which reads that level ahead, and the register file gives
the new ``VERSION`` value. These four units were placed on revision ``5eff7fb``
(``make pnr UNITS="bw_lvl bw_alc bw_ost bw_csr"``, 8 minutes with three cores of a
loaded machine, one unit at a time: 2 for the level table, 2 for allocation, 3 for
the order store and 1 for the register file).

All six units pass in the same way. The unit constraints give every new port the
same budgets as the other ports, and each new output leaves its unit from a
register. The level table's ready outputs, which the new flags reach through its
grant logic, keep 1,038 ps of WC setup slack. The engine and the top only carry the
new signals between the units. The order store's
least WC setup slack, 176.85 ps, is on the path from the totals response port
(``agg_rsp_valid``) into the totals cache entry, which is padded for hold at both
ends. The arbiter's least slack, 5.96 ps BC hold, is on its op word output
(``m_op_data``). Its least WC setup slack, 903.18 ps, is on the ready output of the
uncross op input (``s_unx_ready``), which the empty grants now gate.

Every row of the table below stands for the RTL of revision ``a6a882c``. The rows of
``bw_alc``, ``bw_csr``, ``bw_ctl``, ``bw_eng_arb``, ``bw_lvl`` and ``bw_ost`` name
revisions whose RTL of these units, shared definitions included, is that of
``a6a882c``. The same holds for ``bw_bmp``, which was placed again on revision
``8ea025a`` (``make pnr UNITS=bw_bmp``), where the width of its pointer into the
record of words with one set bit is derived from the bank size (with the same
value), and which gave the same figures there as on ``fd4b3ec``. The other rows
differ from ``a6a882c`` only in shared definitions that their units do not use. For
``bw_agg``, ``bw_ind``, ``bw_ing``, ``bw_oid``, ``bw_prc`` and ``bw_unx`` (revision
``6f83595``) these are the four level fields of the auxiliary word of walker ops,
which only allocation and the order store use, and for ``bw_egr`` (revision
``7011ccb``) a comment.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - Macros
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Revision
   * - ``bw_agg``
     - 6,197
     - 9,710
     - 4
     - 1040.72
     - 55.00
     - 1148.07
     - 21.25
     - ``6f83595``
   * - ``bw_alc``
     - 27,666
     - 32,044
     - 0
     - 164.24
     - 41.73
     - 726.23
     - 12.04
     - ``5eff7fb``
   * - ``bw_bmp``
     - 37,256
     - 41,678
     - 7
     - 468.61
     - 65.24
     - 919.83
     - 4.21
     - ``8ea025a``
   * - ``bw_csr``
     - 13,108
     - 15,028
     - 0
     - 535.20
     - 52.99
     - 1188.34
     - 8.90
     - ``5eff7fb``
   * - ``bw_ctl``
     - 63,464
     - 92,210
     - 10
     - 512.33
     - 63.41
     - 1118.00
     - 15.11
     - ``b281b2a``
   * - ``bw_egr``
     - 7,193
     - 7,900
     - 0
     - 1047.46
     - 56.64
     - 1141.41
     - 8.33
     - ``7011ccb``
   * - ``bw_eng_arb``
     - 1,955
     - 4,354
     - 0
     - 903.18
     - 67.66
     - 1081.90
     - 5.96
     - ``a6a882c``
   * - ``bw_ind``
     - 23,712
     - 25,853
     - 0
     - 369.09
     - 44.17
     - 986.75
     - 8.63
     - ``6f83595``
   * - ``bw_ing``
     - 20,636
     - 22,586
     - 0
     - 702.48
     - 43.07
     - 1195.78
     - 14.26
     - ``6f83595``
   * - ``bw_lvl``
     - 14,305
     - 20,594
     - 24
     - 892.38
     - 57.92
     - 1148.47
     - 15.27
     - ``5eff7fb``
   * - ``bw_oid``
     - 8,574
     - 13,117
     - 24
     - 236.53
     - 44.89
     - 1031.90
     - 9.82
     - ``6f83595``
   * - ``bw_ost``
     - 44,070
     - 64,439
     - 11
     - 176.85
     - 45.13
     - 727.64
     - 6.03
     - ``5eff7fb``
   * - ``bw_prc``
     - 47,693
     - 62,014
     - 4
     - 389.05
     - 33.00
     - 1138.34
     - 6.91
     - ``6f83595``
   * - ``bw_unx``
     - 139,001
     - 168,483
     - 64
     - 296.69
     - 33.16
     - 917.20
     - 8.75
     - ``6f83595``

The bitmap unit doubles its row for the four occupancy planes (7 macros in place of
4), and the scan unit doubles its start view (64 register files in place of 32).

The whole top was run once on revision ``a90c4bc``, which holds the registered APB
response but not the auction kinds (``make pnr-top``). It routes with no DRC
violation and no unrouted net, its routed netlist is equal to the RTL, and it meets
setup at both corners (WC 179.47 ps, BC 570.30 ps), with 329,415 synthesized and
380,805 routed cells and 113 macros. The APB outputs now meet hold (``s_apb_pready``
with 382 ps at WC). Hold misses by 11.27 ps at WC (a ``time_of_day`` input register)
and 7.92 ps at BC (``m_axis_tdata[28]``), with a few more endpoints of the ingress
stamp queue and two macro data pins within 8 ps. The layout settings now repair the
whole top's hold with 30 ps of margin, as for the phase control.

The second and last run of the whole top, with that margin, was made on the release
1.1 RTL of revision ``1246bab`` (``make pnr-top``). It routes with no DRC violation
and no unrouted net, and its routed netlist is proved equal to the RTL, but it
misses WC setup and BC hold (``0 passed, 1 failed``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Synthesized cells
     - 410,035 (100,225 registers)
   * - Routed cells (without tap cells)
     - 576,222
   * - Macros
     - 148
   * - Cell and macro area
     - 364,768 um² in a die of 937 um by 937 um
   * - WC setup slack
     - -37.31 ps
   * - WC hold slack
     - 32.67 ps
   * - BC setup slack
     - 328.72 ps
   * - BC hold slack
     - -126.33 ps
   * - DRC violations, unrouted nets
     - 0, 0
   * - Equivalence of the routed netlist with the RTL
     - equal, 148 macros compared at their pins
   * - Run time
     - 1 hour 50 minutes with four cores of a machine loaded about two and a half
       times over: 6 of synthesis, 90 of layout (22 in the clock tree step and
       its timing repair, 16 in global routing and its repair, 14 in detailed
       routing) and 14 of the corner report and equivalence, which run side by
       side; 7.3 GB of memory in global and detailed routing

The auction kinds add about 80,000 cells and 35 macros to the top, and the clock
tree reaches the registers 1,160 ps to 1,185 ps after the clock root at WC, where it
took about 780 ps on revision ``1160e7d``. After the clock tree the port clock that follows it takes a latency of about 560 ps at the launch of
a port path and 1,095 ps at its capture, because one port clock serves the trees of
both corners. A path from an input to an output with no register between them must
then take at least 457 ps at BC, and the worst one takes 330 ps.

The worst BC hold path runs from ``rst_n`` through the gate of ``s_axis_tready`` to
that output, and misses by 126.33 ps. ``s_apb_pready`` misses by 107.73 ps and
``m_axis_tdata[97]`` by 8.80 ps, and every register and macro pin meets hold at both
corners (14.57 ps at a macro write data pin at BC, 32.67 ps at WC). Hold repair
reported after the clock tree and again after global routing that it could not meet
every hold check within its margin, and it placed about 117,000 hold buffers in the
two steps. It padded the ``rst_n`` branch that the gated output shares with the
ingress registers, with 34 hold buffers on the worst setup path, and that padding
now costs setup. The worst WC setup paths run from ``rst_n`` to entries of the
ingress stamp queue (``u_ing.u_stamp_fifo``), the worst missing by 37.31 ps, with a
total negative slack of -428.05 ps in the flow's final report. The same paths meet
BC setup with 428 ps to spare.

The full size was synthesized on revision ``a6a882c`` of release 1.4 (``make
synth``). It gives 685,450 cells, of them 145,201 registers, and 423 macros (344
``fakeram7_2048x39``, 13 ``fakeram7_256x256`` and 66 ``fakeregfile_128x64``), with
1,308,124 um² of cell and macro area, against 686,002 cells and 1,308,091 um² on
release 1.3. The estimate of the layout that synthesis makes meets the 2.5 ns clock
at the slow corner with 6 ps to spare. Its latest path runs in the order store, from
the row select of the quantity array (``u_eng.u_ost.u_store.u_qty``) to the
difference register of the modify step (``u_decide.u_modify.mod_diff_reg``). On
revision ``5eff7fb`` the estimate met with 0 ps to spare, on the 48-bit subtraction
in allocation from its volume register to the remaining volume of the buy walker
(``u_alc.volume_reg`` to ``u_alc.u_buy.left_reg``), which has not changed since
release 1.2. The report on the unbuffered netlist shows a WNS of -2,506.33 ps and a
TNS of -3,690,816 ps, with the worst paths from the row select of the static field
array (``u_eng.u_ost.u_store.u_static``) to the address pins of its macros, the
macro address fanout described in section Full size. The run took 8 minutes.

The largest arrays at full size were placed again on revision ``b2432e1`` (``make
pnr-full``, 13 minutes with two cores, one unit at a time), whose RTL of both units
is that of releases 1.2 to 1.4. The static order fields now hold the order class as
well and are 156 bits wide. Both units pass, with no DRC violation, every net
routed, no negative slack at WC or BC, and each routed netlist equal to its RTL:

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - Macros
     - Cell and macro area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bw_ram_sp``
     - 1,220
     - 12,152
     - 64
     - 219,197
     - 61.39
     - 144.87
     - 967.51
     - 89.57
   * - ``bw_oid``
     - 10,360
     - 25,497
     - 96
     - 330,142
     - 116.25
     - 51.11
     - 874.97
     - 12.27

The order-ID table's RTL has not changed since release 1.0, and it gives the same
figures as there. The worst WC setup path of ``bw_ram_sp`` now runs from the write data
input (``wdata[68]``) to a write data pin of a macro in a far row (``wd_in[29]`` in
row 11), padded for hold like the address path above, and meets 2.5 ns with 61.39 ps
to spare.

The synthesized netlist of the whole top at the layout size was simulated on
revision ``a6a882c`` of release 1.4 (``make netlist``). Synthesis gives 445,095
cells. ``smoke`` and the ``random`` session of seed 1 (9,965 records, 13,336
messages) pass, with every message matching the model. The reset check from unknown
values passes: with ``rst_n`` low for one cycle, every control output is known in all
2,000 cycles after it.

Whole top
=========

The whole ``bw_top`` at the layout size runs as one unit of the same flow, with
the same settings and constraints as the units::

   make pnr-top

This is ``make pnr UNITS=bw_top``, and its results stay in ``build/pnr/bw_top/``.
It differs from the unit runs in one setting. The clock reaches the whole top's
registers about 780 ps after the clock root at WC, and the 150 ps source latency
of the port clock in the unit constraints then stands for neighbours whose clock
comes more than 600 ps earlier. Against it the APB read data missed WC setup by up
to 725 ps after the clock tree, and every input would need that difference as hold
padding. The neighbouring blocks of the chip sit on the same balanced tree, so the
whole top's port clock is made to follow its own tree before every timed step and
before the corner report (``tools/pnr_unit.mk``). The budgets of 600 ps and 50 ps
then apply as if the neighbours' registers were clocked with the top's own.

On the RTL of revision ``1160e7d`` the whole top routes with no DRC violation and
no unrouted net, meets setup at both corners, and its routed netlist is proved
equal to the RTL, but it misses hold at both corners on the APB outputs:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Synthesized cells
     - 327,571 (82,180 registers)
   * - Routed cells (without tap cells)
     - 439,059
   * - Macros
     - 113
   * - Cell and macro area
     - 329,458 um² in a die of 895 um by 895 um
   * - WC setup slack
     - 59.90 ps
   * - WC hold slack
     - -166.84 ps
   * - BC setup slack
     - 374.81 ps
   * - BC hold slack
     - -284.08 ps
   * - DRC violations, unrouted nets
     - 0, 0
   * - Equivalence of the routed netlist with the RTL
     - equal, 113 macros compared at their pins
   * - Run time
     - 34 minutes with three cores of a loaded machine: 3 of synthesis, 29 of
       layout (9 of them in the clock tree step and its timing repair, 5 in
       detailed routing) and 3 of the corner report and equivalence; 6.0 GB of
       memory in detailed routing

Every endpoint that misses hold is an output of the register block
(``s_apb_pslverr`` and bits of ``s_apb_prdata``) on a path that starts at an APB
input. ``s_apb_pslverr`` and ``s_apb_prdata`` are gated by the transfer inputs,
so ``s_apb_pwrite`` reaches them through about 300 ps of logic and no register.
The port clock that follows the tree takes a latency of 539 ps at the launch of
such a path and 1,081 ps at its capture, because one port clock has to serve the
trees of both corners. The path therefore needs 1,051 ps of arrival at the output
and has 885 ps at WC and 767 ps at BC. Hold repair reported that it could not
meet every hold check within its margin. The same outputs are also reached from
registers of the register block with only 79 ps of WC setup slack, and repair did
not pad the input branch on its own. Every register endpoint meets hold at both
corners (7 ps at BC at least), and no port path of the units sees this miss,
because there the port clock has a fixed latency of 150 ps.

Setup is met at both corners. The worst WC setup paths end at
``u_csr.u_stage.ref_price_reg`` (59.90 ps) and at ``s_apb_pslverr`` (78.72 ps).
The ``time_of_day`` inputs that missed WC setup on an earlier revision now reach
the end and sweep comparisons through a register, and no longer limit the top.
The register file offsets moved all 32 register files of the top, and detailed
routing converged with no violation after six iterations.

Units not run as a whole
========================

``bw_eng`` synthesizes to about 73,000 cells at the layout size, past the limit
for one run, so its op arbiter (``bw_eng_arb``) and its five storage units
(``bw_oid``, ``bw_ost``, ``bw_lvl``, ``bw_bmp`` and ``bw_agg``) are run as units of
their own. What ``bw_eng`` adds around them (the ``init_done`` gate and two small
count adjustments) and the wiring of ``bw_top`` are not placed on their own.
``bw_unx``, ``bw_prc``, ``bw_ctl`` and, from release 1.2, ``bw_ost`` (44,070 cells)
are also past 40,000 cells, but they are run whole because the flow closes them.

``make pnr UNITS=bw_eng`` runs the whole engine as one unit: 72,998 synthesized
cells, 132,371 routed cells and 67 macros. It routes with no DRC violation and no
unrouted net, and its routed netlist is proved equal to the RTL, but it misses
timing at both corners. The unit list therefore leaves it out.

.. list-table::
   :header-rows: 1

   * - RTL
     - WC setup (ps)
     - BC hold (ps)
     - Worst WC setup path
   * - Op arbiter without its output register
     - -410
     - -4
     - ``s_rec_valid`` through the arbiter's grant select and its fan-out over the
       op word into ``u_ost.u_op_queue``
   * - Op arbiter with its output register
     - -87
     - -6
     - ``agg_walk_buy_req_valid`` through the port choice of ``bw_agg`` to the
       address of a totals macro

The engine's clock tree reaches its registers and macros 0.7 ns to 0.9 ns after the
clock root, while the port clock stands for neighbouring registers whose clock
arrives after 150 ps. Every input must therefore be delayed by about 0.6 ns to meet
hold, and hold repair places that padding where an input's short and long paths
meet, up to 2 ns on one path. On the worst path with the arbiter register the logic takes
about 0.45 ns and the padding about 2 ns. The arbiter register took the op word's
select fan-out off such a path. The hold misses at BC are register-to-macro write
data paths in ``bw_bmp``, where the routed clock skew exceeds the 10 ps hold margin.

Two runs have been made, and the miss stands with the figures above. The fix that
remains is in the constraints: give the port clock the insertion delay of the
unit's own tree as its source latency, so that the port budgets stand for
neighbours on the same tree and no input needs padding, and raise the hold repair
margin for the macro write data. In the RTL, a register on every input of
``bw_eng`` would move the padding onto paths without logic, at one more cycle on
every storage port request.

Notes
=====

In ``bw_ost`` the displayed-quantity half of the order quantity RAM is written but
never read at the unit's ports, so synthesis would remove that macro. The unit
synthesis keeps every macro that the RAM wrappers place, so that the layout holds
the memories of the RTL and the equivalence check can pair each macro with its
reference.
