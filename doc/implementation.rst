Implementation notes
====================

The block is synthesized whole for ASAP7 with Yosys and timed with OpenSTA
at the slow (WC) and fast (BC) corners. It is laid out unit by unit, because
it is too large for one layout run on our machines, and three units are laid
out at a reduced size. Every figure below names the make target that measured
it and the RTL it ran on. "This revision" is the RTL with V21 to V25 of the design review. "RTL before V23" is the same RTL without V23 to V25, which change pk_map only (and a comment in pk_brx_queue), and "RTL before V21" is that RTL also without V21 and V22, which change pk_plan and pk_range_win only. Run times come from a machine with
8 cores and 23 GB that ran other simulations and layouts at the same time, so
they are longer than those of a quiet machine.

Synthesis and timing
--------------------

``make synth`` synthesizes the full build flat and runs ``syn/sta.tcl`` at
both corners, before placement, with ideal clocks and no wires. The
``s_axil_aclk`` slack includes the bound of 1,875 ps on every path between
the two clocks. ``make synth SYNTH_HIERARCHICAL=1`` keeps the units apart, so
they are not optimized across their boundaries, and prints the cells of each
unit. Both runs are of the RTL before V23, on 4 cores each, run side by side,
so their pk_map (u_map) is the ring of 64 register files.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth``
     - ``make synth SYNTH_HIERARCHICAL=1``
   * - Standard cells (flops)
     - 282,735 (45,218)
     - 294,175 (45,860)
   * - Macros
     - 172
     - 172
   * - Area, standard cells and macros
     - 38,746 + 54,026 um2
     - 40,320 + 54,026 um2
   * - Worst setup slack, ``clk``, WC / BC
     - +215.6 / +896.6 ps
     - +280.3 / +998.6 ps
   * - Worst hold slack, ``clk``, WC / BC
     - 0.0 / -2.3 ps (82 endpoints at BC)
     - 0.0 / -2.3 ps (85 endpoints at BC)
   * - Worst setup slack, ``s_axil_aclk``, WC / BC
     - +1,624.7 / +1,755.6 ps
     - +1,599.5 / +1,744.0 ps
   * - Worst hold slack, ``s_axil_aclk``, WC / BC
     - +100.2 / +48.9 ps
     - +100.2 / +48.9 ps
   * - Wall time
     - 21 min
     - 19 min

The hold endpoints at BC are write pins of register files driven straight
from flops (the monitor's payload file and the discovery log of pk_range).
With ideal clocks and no wires they are a few picoseconds short, and the hold
repair of the layout fixes them. The fake macros have one liberty view, used
at both corners. The worst ``clk`` path of the flat run lies inside the read-modify-write
stage of pk_stat, and that of the hierarchical run runs from
``u_range.walk_idx_reg`` into the update queue of pk_range.

The cells of each unit from the hierarchical run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Flops
     - Macros
     - Cell area (um2)
     - Macro area (um2)
   * - u_csr
     - 64,217
     - 9,748
     - 18
     - 8,674
     - 14,617
   * - u_map
     - 12,458
     - 998
     - 64
     - 1,446
     - 17,612
   * - u_stat
     - 9,056
     - 1,354
     - 28
     - 1,200
     - 7,705
   * - u_range
     - 50,789
     - 7,605
     - 7
     - 6,859
     - 1,734
   * - u_mon
     - 52,248
     - 7,498
     - 5
     - 7,215
     - 559
   * - u_dba
     - 26,104
     - 6,375
     - 8
     - 4,318
     - 2,202
   * - u_ctx
     - 8,650
     - 1,788
     - 18
     - 1,305
     - 4,953
   * - u_plan
     - 15,444
     - 2,359
     - 10
     - 2,131
     - 1,981
   * - u_rpt
     - 18,582
     - 3,053
     - 6
     - 2,469
     - 1,266
   * - u_brx
     - 23,497
     - 3,662
     - 0
     - 3,126
     - 0
   * - u_notice
     - 11,340
     - 1,228
     - 8
     - 1,349
     - 1,430
   * - u_tbase
     - 1,468
     - 170
     - 0
     - 187
     - 0
   * - top
     - 322
     - 22
     - 0
     - 36
     - 0
   * - total
     - 294,175
     - 45,860
     - 172
     - 40,315
     - 54,059

pk_csr, pk_mon and pk_range are over the 40,000 cells that one unit layout
can take on our machines, so each is laid out at a reduced size (below).

The u_map row is of the frame ring on 64 register files. The ring is now
built on eight fakeram7_256x256, and ``make synth`` has not been run on it.
To compare the two, we synthesized pk_map alone at both revisions with the
same Yosys script: ``read_liberty -lib`` of every fake macro, ``read_slang
-DSYNTHESIS`` of pk_map, pk_map_crc and ``rtl/common``, ``synth -top pk_map
-flatten``, ``dfflibmap`` and ``abc`` onto the ASAP7 RVT slow-corner
liberty, then ``stat -liberty``. Unlike the flow it maps with ABC, so its
cell counts are lower than in the table above. The flops and macro area of
the register-file ring match that table. The outline column adds the 2 um
placement halo of ``syn/config.mk`` to each macro's LEF outline.

.. list-table::
   :header-rows: 1

   * - Frame ring
     - Standard cells
     - Flops
     - Cell area (um2)
     - Macros
     - Macro area (um2)
     - Outline with halo (um2)
   * - 64 fakeregfile_128x64, 1R1W
     - 10,476
     - 998
     - 1,107
     - 64
     - 17,612
     - 29,743
   * - 8 fakeram7_256x256, one port
     - 10,696
     - 1,517
     - 1,237
     - 8
     - 22,015
     - 26,224

The liberty area of the macros grows by a quarter, but their outline with the
halo, which standard cells cannot use, shrinks by 3,519 um2. The 519 added
flops are mostly the two row buffers and the gather registers, and they add
130 um2 of cell area. No layout of the new ring has been run.

Layout
------

``make pnr`` runs the OpenROAD flow on ASAP7 once per unit, with the unit as
the top, from ``syn/config.mk`` and ``syn/constraint.sdc``, into
``build/pnr/<unit>``, and ``scripts/pnr_report.py`` prints the figures.
``PNR_UNITS`` lists all twelve units, and a bare ``make pnr`` runs nine at
full size and pk_range, pk_mon and pk_csr at their reduced sizes.

Integrators should note these settings of a unit run:

- Each unit port becomes a pin with 500 ps maximum and 20 ps minimum delay
  against ``clk`` (1,500 ps and 100 ps against ``s_axil_aclk``). The delays
  start at the clock pin of one of the unit's own flops, so that they carry
  the insertion delay of the clock tree as a neighbour's flop would. These
  budgets are assumed, not derived from the block, so a path between two
  units has not been timed through a layout.
- Hold is repaired to a margin of 10 ps, and to 50 ps in pk_rpt, pk_range
  and pk_map, because a pin fed from a port or flop loses about 30 ps of hold
  from WC to BC at a fake macro, whose single liberty view serves both
  corners.
- Units with many macros get a lower utilization and a wider macro halo
  (``syn/config.mk``).

Each row is one ``make pnr UNIT=<unit>`` run. Cells are the standard cells of
the finished layout without fillers. Every row has every net routed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Cell / macro area (um2)
     - Util.
     - WNS WC
     - WHS WC
     - WNS BC
     - WHS BC
     - DRC
     - Run time
     - RTL
   * - pk_tbase
     - 1,672
     - 0
     - 198 / 0
     - 44%
     - +419.7 ps
     - +35.4 ps
     - +661.3 ps
     - +28.4 ps
     - 0
     - 31 min, 2 threads
     - this revision
   * - pk_ctx
     - 13,312
     - 18
     - 1,504 / 5,056
     - 31%
     - +361.1 ps
     - +3.7 ps
     - +720.0 ps
     - +13.5 ps
     - 0
     - 20 min, 4 threads
     - this revision
   * - pk_rpt
     - 21,211
     - 6
     - 2,674 / 1,328
     - 43%
     - +520.2 ps
     - +87.7 ps
     - +812.3 ps
     - +39.3 ps
     - 0
     - 42 min, 3 threads
     - this revision
   * - pk_notice
     - 14,785
     - 8
     - 1,590 / 1,532
     - 43%
     - +574.5 ps
     - +8.2 ps
     - +800.3 ps
     - +12.5 ps
     - 0
     - 30 min, 3 threads
     - this revision
   * - pk_brx
     - 23,600
     - 0
     - 3,169 / 0
     - 41%
     - +282.1 ps
     - +20.0 ps
     - +835.2 ps
     - +14.0 ps
     - 0
     - 130 min, 4 threads
     - this revision
   * - pk_plan
     - 17,705
     - 10
     - 2,263 / 2,094
     - 37%
     - +325.2 ps
     - +25.5 ps
     - +885.7 ps
     - +8.8 ps
     - 0
     - 84 min, 2 threads
     - this revision
   * - pk_stat
     - 22,920
     - 28
     - 1,726 / 7,865
     - 27%
     - +485.0 ps
     - +44.1 ps
     - +924.2 ps
     - +16.4 ps
     - 0
     - 80 min, 3 threads
     - earlier RTL, equivalent but for 740 mask ties
   * - pk_dba
     - 27,968
     - 8
     - 4,461 / 2,247
     - 42%
     - +259.4 ps
     - +8.8 ps
     - +858.9 ps
     - +12.6 ps
     - 0
     - 92 min, 3 threads
     - earlier RTL, proved equivalent
   * - pk_range, 48 ONUs
     - 34,980
     - 1
     -
     -
     - +39.5 ps
     - +78.7 ps
     - +727.8 ps
     - +31.7 ps
     - 0
     - 78 min
     - earlier RTL, before V22, 24 mask ties
   * - pk_mon, DEPTH 32
     - 31,146
     - 5
     - 4,282 / 643
     - 41%
     - +339.3 ps
     - +13.7 ps
     - +904.7 ps
     - +13.9 ps
     - 0
     - 74 min, 4 threads
     - earlier RTL, proved equivalent
   * - pk_map
     - 27,400
     - 8
     - 2,380 / 22,344
     - 41%
     - +58.6 ps
     - +88.3 ps
     - +629.6 ps
     - +19.0 ps
     - 0
     - 34 min, 4 threads
     - this revision
   * - pk_csr, 4 slots
     - 47,410
     - 18
     - 5,987 / 14,888
     - 41%
     - +339.2 ps
     - +39.8 ps
     - +664.3 ps
     - +9.6 ps
     - 0
     - 124 min, 2 threads
     - this revision

Notes on the rows:

- pk_plan, pk_tbase and pk_brx were laid out on this revision. pk_plan ran
  beside two synthesis runs and the long list, and pk_tbase and pk_brx beside
  the long list, a synthesis, the gate-level builds and another layout. pk_tbase gives the
  figures of its earlier layout, because the synthesis step of the flow
  gives the same netlist for it on both RTLs. pk_ctx, pk_rpt and pk_notice
  ran on the RTL before V21, which is the RTL of this revision for these
  units.
- pk_rpt's clock tree step found 780 endpoints under its 50 ps hold margin
  and inserted 955 hold buffers.
- pk_ctx's hold slack at WC (+3.7 ps) and pk_dba's (+8.8 ps) are under the
  10 ps repair margin and still positive.
- pk_stat ran with a macro halo of 4 and 25% utilization. A halo of 2 at 30%
  left cells between two register-file tiles in detailed placement
  (DPL-0036), and a halo of 6 found no macro tiling (MPL-0003). A layout of
  pk_stat on this revision was ended in detailed routing, after its first
  pass, to free the machine for the CI run.
- pk_range's setup slack at WC is small. Its worst path runs from the walk
  index to the update queue values, which are flops at 48 ONUs.
- pk_map ran on its ring of eight fakeram7_256x256 at 40% utilization (a
  core of 59,760 um2), beside the mutant run of the CI script. Its detailed
  routing took 26 min and peaked at 19.0 GB with 4 threads. The flow's
  synthesis step gave 12,812 standard cells and 8 macros (22,015 um2 of
  the 23,606 um2 in its statistics), against 12,458 cells and 64 register
  files (17,612 um2 of macros) for u_map in ``make synth
  SYNTH_HIERARCHICAL=1`` of the RTL before V23. The first layout, with the
  hold margin of 10 ps, missed hold at BC by 10.7 ps on a write data pin of
  a record macro fed from the gather register, so pk_map now has the 50 ps
  margin of pk_rpt, and its clock tree step inserted 3,275 hold buffers
  (1,550 in the first). Its worst WC setup path ends at an address pin of a
  record macro, and at BC the worst setup path runs from the ``map_close``
  port to the ``stat_ring_rd_gnt`` port through the ring port arbitration.
- The reduced pk_csr ran at 40% utilization (a core of 50,633 um2) with 2
  threads, beside the unit and top-level simulations of other work. Its
  detailed routing took 102 min and peaked at 19.5 GB, and left 0
  violations after its seventh iteration. Its hold slack at BC (+9.6 ps) is
  under the 10 ps repair margin and still positive.

The layouts of pk_stat, pk_dba and the reduced pk_range and pk_mon were made
from the RTL before the write-mask option of the RAM wrapper. Since then the files of
these units have changed only in ``pk_ram_1r1w.v``, which gained the option,
in ``pk_ram_tile_1r1w.v``, which now places the masked tile of
``pk_ram_tile_1r1w_mask.v``, and in two unused defines of ``pk_defs.vh``.
``scripts/equiv_rev.sh a148485 <unit> build/equiv`` elaborates a unit at
both revisions as the synthesis step of the flow does, with the settings of
``syn/config.mk`` for the reduced units. The register-file macros are black
boxes, so both copies get the same read data and every macro input pin is
compared. Yosys (``equiv_make``, ``equiv_struct``, ``equiv_simple``,
``equiv_induct``) then proves that from equal register states the two copies
give equal unit outputs and equal macro inputs in every cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Result
     - Run time
   * - pk_stat
     - 28
     - outputs proved, 740 mask pins differ
     - 7 s
   * - pk_dba
     - 8
     - proved
     - 68 s
   * - pk_range, 48 ONUs
     - 1
     - outputs proved, 24 mask pins differ
     - 8 min
   * - pk_mon, DEPTH 32
     - 5
     - proved
     - 34 s

The mask pins that differ belong to padding bits, where the wrapper places a
RAM on tiles wider than its word. In pk_stat these are ``u_rmw`` (96 bits on
two 64-bit columns), ``u_gnt.u_records`` (27 bits) and ``u_rx.u_events`` (17
bits), and in pk_range ``u_win.u_log`` (22 bits on a 46-bit tile). The
earlier RTL tied the write mask of the padding bits high and the current RTL
ties it low. Padding bits are never read. With these ties set high by hand in
the elaborated current copy as well, both units were proved equivalent (4 s
and 8 min). The layouts of pk_dba and pk_mon therefore stand for this
revision. Those of pk_stat and pk_range stand for it except that they tie
those 740 and 24 macro pins high, and pk_range's is also before V22.

The peak memory of detailed routing grows with the die area and the net
count, and detailed routing keeps a working grid per thread. The largest
runs that finished peaked at 10 to 13 GB (pk_dba 10.8 GB and pk_stat 12.8 GB
with 3 threads, pk_mon 10.3 GB with 4). The reduced pk_csr peaked at 19.5 GB with 2 threads, after an
earlier run with 4 threads was ended at 21.3 GB.

Reduced units
-------------

pk_range, pk_mon and pk_csr are built at a reduced size for their layout run
only, from the same sources and SDC. ``make pnr UNIT=<unit>`` needs no extra
arguments, and ``make synth``, ``make elab``, ``make lint`` and every
simulation build the full size. No reduced unit is simulated as a whole, so
these layouts show area, timing and routability, not function.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full size
     - Layout size
     - Standard cells (flow synthesis step)
     - Setting
   * - pk_range
     - 256 ONUs, 49,721 cells
     - 48 ONUs
     - 32,831
     - ``-D PK_UNIT_ONUS=48``
   * - pk_mon
     - 64 list entries, 51,944 cells
     - 32 entries
     - 29,852
     - ``VERILOG_TOP_PARAMS="DEPTH 32"``
   * - pk_csr
     - 32 pinned slots, 60,674 cells
     - 4 slots
     - 37,145
     - ``-D PK_UNIT_PINS=4``

The cell counts are those of the synthesis step of the flow alone (for
example ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
UNIT=pk_range WORK_HOME=build/size/pk_range synth``), on the RTL before the
moved-bit tiles, and were not measured again.

- pk_range keeps the 8 bits of the ONU number, so every port except the three
  per-ONU vectors keeps its width and the pipelines are those of the full
  unit. The count must be a multiple of 16, the group count of the window
  search. Below 187 ONUs the EqD value RAM, and below 65 the two update
  queues, are built from flops, so the reduced unit keeps one macro of seven
  (the discovery log).
- pk_mon's list depth must be a power of two. Every size keeps the five
  register files, whose depth is fixed for the op and suspension queues.
  The 32 entries are too few for the densest burst pattern (53 at the peak
  of mon_dense).
- pk_csr keeps the 5-bit slot number and the register words of all 32 slots,
  of which the missing ones read 0 and ignore writes. Only the four per-slot
  vectors narrow, with the slot registers and the slot state of the commit
  check. The count must be a power of two. Each slot costs about 840 cells.
  Fewer ONUs shrink pk_csr little, because the pinned-slot table stays in
  flops.

Gate-level checks
-----------------

``make gate`` builds the netlist of ``make synth`` in Verilator, with cell
models that Yosys writes from the liberty files of the flow and the macro
models of ``rtl/common/macros``, and runs strobe_short on it with the
reference model and scoreboard. Only the invariant checker is bound, because
the other checkers reach into units that the netlist no longer has.
``make xcheck`` and ``make xcheck-gate`` run a plain Verilog testbench in
Icarus from X, with traffic on every port, and check every valid, ready,
strobe, irq and AXI response output in every cycle after reset. ``make
xcheck`` runs in CI.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - RTL
     - Result
   * - Netlist under strobe_short
     - ``make gate``, with ``NETLIST`` set to the netlist of ``make synth
       SYNTH_HIERARCHICAL=1``
     - before V21
     - pass, 18 maps, 242 records and 194 strobes compared, 0 errors, 144
       receiver strobes on their words (build 1,343 s, run 1,108 s, peak
       6.6 GB in Verilator)
   * - Start from X, netlist
     - ``make xcheck-gate``, with the same ``NETLIST``
     - before V21
     - pass, 4,000 ``clk`` and 1,499 ``s_axil_aclk`` cycles (build 2,141 s,
       run 658 s)
   * - Start from X, RTL
     - ``make xcheck``
     - this revision
     - pass, 20,000 ``clk`` and 7,499 ``s_axil_aclk`` cycles (93 s in the CI
       run)

CI time
-------

One ``bash .ci/run`` on a clean clone of this revision with an empty HOME, on
a machine with ``nproc`` 8, ran its steps up to the mutants beside the
layout of pk_map and passed each of them. It was then stopped, because the
memory guard of the machine ended compiler runs of its mutant builds while
the layout routed, so no whole-run time exists for this revision. The
mutant table was run again on its own (below).

.. list-table::
   :header-rows: 1

   * - Step
     - Make target
     - Wall time
   * - Lint, both builds
     - ``make lint BUILD=full``, ``make lint BUILD=min``
     - 3 s and 2 s
   * - Elaboration, both builds
     - ``make elab BUILD=full``, ``make elab BUILD=min``
     - 4 s and 3 s
   * - Proofs (10 of 10 pass), 2 jobs
     - ``make formal FORMAL_JOBS=2``
     - 101 s
   * - CI list of both builds, instrumented, with the coverage report (49
       passed, 0 failed), 8 jobs
     - ``make coverage JOBS=8``
     - 627 s
   * - Start from X, RTL
     - ``make xcheck``
     - 27 s
   * - Mutant table with its proofs
     - ``make mutants JOBS=8``
     - 663 s, run alone after the other steps (51 rows, 40 killed, M11, M12,
       M16, M21, M42, M70, M71, M73, M74 and M78 proved equivalent, M80 not
       killed). The assertion ``a_row_write_open`` was then added to the
       pk_map checker, and unit_map on M80's tree fails on it. The whole
       table was not run again

The sum of these steps is 1,430 s (24 min) before the package installs of
``.ci/run``. The last whole run, of the RTL before V23, passed in 3,451 s
beside other work, and the best whole-run figure as one run is 36 min 38 s,
from an earlier revision with little else running, so the half hour is
missed.
