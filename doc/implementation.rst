Implementation notes
====================

The block is synthesized whole for ASAP7 with Yosys and timed with OpenROAD
at the slow (WC) and fast (BC) corners. It is laid out unit by unit, because
it is too large for one layout run on our machines, and three units are laid
out at a reduced size. Every figure below names the make target that measured
it and the RTL it ran on. Run times come from a machine loaded with other
runs.

Revisions
---------

An RTL label names the rows of Findings from verification in the design
review that the run had. "RTL before Vn" has the changes before Vn and not
Vn itself.

- RTL before V11 has V1 to V10.
- RTL before V14 adds V11 to V13, the monitor's register files and the split
  of the commit check, register file and DBA pass.
- RTL before V15 adds V14 with the moved bits of pk_rpt in flops, the window
  search fix of pk_range and the pinned-slot option of pk_csr.
- RTL before V16 adds V15.
- RTL of V16 adds V16 and none of the changes below.
- After V16 came the moved-bit tiles (the register-file tiles of V14, with a
  write-mask option of the RAM wrapper that only pk_rpt uses), V20 (pk_ctx
  and pk_csr_table), V17 (pk_brx and pk_brx_queue), V18 (pk_notice,
  pk_rpt and the wiring of pk_top) and V19 (pk_plan and its wiring).
- RTL of V21 adds V21, a flop and the gating of the window list inputs in
  pk_plan. No figure of these notes was measured on it, so "current RTL"
  below stands for the RTL before V21.

A unit run made on the RTL of V16 can instead be labelled by the next change
that touches the unit, for example "RTL before V17" for the layout of pk_brx.

Synthesis and timing
--------------------

``make synth`` synthesizes the full build flat and runs ``syn/sta.tcl`` at
both corners, before placement, with ideal clocks and no wires. The
``s_axil_aclk`` slack includes the bound of 1,875 ps on every path between
the two clocks. The run on the current RTL took about 40 minutes on 4 cores
beside the CI run, simulations and layouts.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack, ``clk``
     - +103.4 ps
     - +896.6 ps
   * - Worst hold slack, ``clk``
     - 0.0 ps
     - -2.3 ps
   * - Worst setup slack, ``s_axil_aclk``
     - +1,622.5 ps
     - +1,754.6 ps
   * - Worst hold slack, ``s_axil_aclk``
     - +100.2 ps
     - +48.9 ps

All figures are of the current RTL. The block has 283,164 cells (45,216
flops) and 172 macros, 92,781.6 um2 in all, of which 38,755.2 um2 are
standard cells. The hold violations at BC are write pins of register files
driven straight from flops (the payload file of the monitor's list among
them), and are left to the hold repair of the layout.

The worst ``clk`` path into each of the six units with the least slack, at
the slow corner, as printed by the unit sections of ``syn/sta.tcl`` in the
same run:

.. list-table::
   :header-rows: 1

   * - Slack
     - From
     - To
   * - +103.4 ps
     - ``u_range.walk_idx_reg[1]``
     - ``u_range.pqueued_reg[86]``
   * - +151.0 ps
     - ``_473847_``, a renamed flop
     - ``u_map.crc_reg[23]``
   * - +269.2 ps
     - ``g_notice.u_notice.x_addr[7]``
     - the notice store RAM
   * - +289.0 ps
     - ``_473868_``, a renamed flop
     - ``u_plan.desc_last_reg[16]``
   * - +318.4 ps
     - ``u_dba.u_pass.r_weight_reg[5]``
     - ``u_dba.u_pass.a_prev_hi_reg[36]``
   * - +353.7 ps
     - ``u_brx.g_kind[0].u_queue.fifo_rd_ptr_reg[0]``
     - ``u_brx.g_kind[0].u_queue.fire_profile[0]``

On the RTL of V16 the same command gave +149.1 ps at WC with the worst path
in the CRC of pk_map, and on the RTL before V15 +185.5 ps with the worst path
in pk_range as now. pk_range has not changed between those runs.

Three units were also timed alone, with the synthesis step of the layout
flow on the unit (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
UNIT=<unit> synth``) and ``syn/sta.tcl`` with ``STA_TOP=<unit>``, before
placement. ``make synth`` has no unit top.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - pk_notice
     - of V18
     - 11,320 (1,347.8 um2) and 8 macros (1,430.4 um2)
     - +771.3 ps
     - +2.6 ps
     - +844.6 ps
     - +1.8 ps
   * - pk_brx
     - of V17
     - 23,094
     - +602.9 ps
     -
     -
     -
   * - pk_mon
     - before V14
     - 51,944
     - +497.1 ps
     -
     -
     - -10.4 ps

The paths of pk_brx and the hold endpoints of pk_mon are described in the
known issues.

Cells per unit
--------------

``make synth SYNTH_HIERARCHICAL=1`` keeps the units apart, and
``scripts/synth_units.py`` prints the table. On the RTL before V15 it gives
300,610 cells and a worst ``clk`` setup slack of +271.0 ps at WC, because the
units are not optimized across their boundaries. The run took 14 minutes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Cell area (um2)
     - Macro area (um2)
   * - u_csr
     - 64,604
     - 9,765
     - 18
     - 8,705
     - 14,617
   * - u_map
     - 12,540
     - 998
     - 64
     - 1,454
     - 17,612
   * - u_mon
     - 53,127
     - 7,498
     - 5
     - 7,310
     - 559
   * - u_stat
     - 9,230
     - 1,354
     - 28
     - 1,201
     - 7,705
   * - u_range
     - 50,079
     - 7,604
     - 7
     - 6,753
     - 1,734
   * - u_dba
     - 26,126
     - 6,375
     - 8
     - 4,312
     - 2,202
   * - u_ctx
     - 8,609
     - 1,788
     - 18
     - 1,300
     - 4,953
   * - u_plan
     - 15,238
     - 2,354
     - 10
     - 2,108
     - 1,981
   * - u_rpt
     - 31,217
     - 4,961
     - 4
     - 4,078
     - 1,101
   * - u_brx
     - 18,906
     - 3,554
     - 0
     - 2,688
     - 0
   * - u_notice
     - 9,142
     - 882
     - 5
     - 1,066
     - 1,330
   * - u_tbase
     - 1,470
     - 170
     - 0
     - 190
     - 0
   * - top
     - 322
     - 22
     - 0
     - 36
     - 0
   * - total
     - 300,610
     - 47,325
     - 167
     - 41,200
     - 53,794

u_rpt in this table holds its two banks of 1,024 moved bits in flops, each
read through a 1,024-to-1 multiplexer. With the moved-bit tiles each bank is
one fakeregfile_32x46 written one bit at a time, and the synthesis step of
the layout flow on pk_rpt alone gives 18,469 standard cells, 3,052 flops and
6 macros (31,491, 5,040 and 4 with the banks in flops). u_csr, u_mon and
u_range are over the 40,000 cells of a unit layout.

The synthesis step with ``SYNTH_HIERARCHICAL=1`` on pk_csr alone, on the RTL
before V14, gives the cells per submodule below. A row leaves out the
instances of the other rows and counts the RAM macros it holds. pk_csr_axil
and pk_hs_dst are in the pk_csr row, and the sequence and verdict of
pk_csr_check in u_config.

.. list-table::
   :header-rows: 1

   * - Instance
     - Standard cells
     - Flops
     - Macros
   * - pk_csr (AXI side, access, statistics window)
     - 1,467
     - 283
     - 0
   * - u_config (shadow and active registers, commit sequence)
     - 25,007
     - 4,634
     - 0
   * - u_config.u_check.u_pin
     - 8,640
     - 808
     - 0
   * - u_config.u_check.u_budget
     - 3,501
     - 366
     - 0
   * - u_config.u_check.u_profile
     - 3,187
     - 165
     - 0
   * - u_config.u_check.u_table
     - 2,547
     - 554
     - 8
   * - u_event
     - 7,763
     - 1,093
     - 0
   * - u_table (window)
     - 2,758
     - 438
     - 0
   * - u_table.u_sla_bank
     - 4,891
     - 578
     - 8
   * - u_table.u_onu_bank
     - 1,821
     - 310
     - 2
   * - total
     - 61,582
     - 9,229
     - 18

Layout
------

``make pnr`` runs the stock OpenROAD flow on ASAP7 once per unit, with the
unit as the top, from ``syn/config.mk`` and ``syn/constraint.sdc``, into
``build/pnr/<unit>``. ``scripts/pnr_report.py`` prints the figures. About
30,000 cells route in an hour on our machines, so the block is not laid out
whole. ``PNR_UNITS`` lists all twelve units, and a bare ``make pnr`` runs
nine at full size and pk_range, pk_mon and pk_csr at their reduced sizes.

Each unit port becomes a pin with the delays of its port group in the SDC,
500 ps maximum and 20 ps minimum against ``clk``. They are measured from the
clock pin of one of the unit's own flops, so that they carry the insertion
delay of the clock tree as a neighbour's flop would. These budgets are
assumed, not derived from the block. Hold is repaired to a margin of 10 ps,
and to 50 ps in pk_rpt and pk_range. The fake macros have one liberty view
for both corners, so a pin fed from a port or flop loses about 30 ps of hold
from WC to BC while the repair works at WC. With a 10 ps margin pk_rpt
ended at -9.8 ps at BC on a write data pin of its FIFO RAM (RTL before V15),
and the reduced pk_range at -1.2 ps on a read address pin of its discovery
log (RTL before V16).

Each row below is one ``make pnr UNIT=<unit>`` run. Cells are the flow's
standard-cell count of the finished layout, without fillers.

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
     - Unrouted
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
     - 0
     - 3 min
     - of V16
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
     - 0
     - 20 min
     - of V20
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
     - 0
     - 42 min
     - current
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
     - 0
     - 30 min
     - current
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
     - 0
     - 80 min
     - of V16
   * - pk_plan
     - 17,373
     - 10
     - 2,224 / 2,094
     - 36%
     - +251.5 ps
     - +24.9 ps
     - +843.6 ps
     - +15.6 ps
     - 0
     - 0
     - 60 min
     - current
   * - pk_brx
     - 21,624
     - 0
     - 2,992 / 0
     - 41%
     - +200.4 ps
     - +14.6 ps
     - +816.8 ps
     - +16.2 ps
     - 0
     - 0
     - 46 min
     - before V17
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
     - 0
     - 92 min
     - of V16
   * - pk_range, 48 ONUs
     - 34,980
     -
     -
     -
     - +39.5 ps
     - +78.7 ps
     - +727.8 ps
     - +31.7 ps
     - 0
     -
     - 78 min
     - before V16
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
     - 0
     - 74 min
     - before V17
   * - pk_map
     - no finished layout
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - pk_csr, 4 slots
     - no finished layout
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -

Notes on the rows:

- pk_notice and pk_rpt ran with 3 threads each, side by side and beside a
  synthesis and simulations. pk_plan ran with 2 threads beside the CI run.
- pk_ctx is current. Its hold slack at WC (+3.7 ps) and that of pk_dba
  (+8.8 ps) are under the 10 ps repair margin and still positive.
- pk_mon's own files are unchanged since its run, and the RAM wrapper has
  since gained the write-mask option, which pk_mon does not use.
- pk_stat ran with a macro halo of 4 and 25% utilization. A halo of 2 at 30%
  left cells between two register-file tiles in detailed placement
  (DPL-0036), and a halo of 6 found no macro tiling (MPL-0003).
- pk_rpt's clock tree step found 780 endpoints under its 50 ps margin and
  inserted 955 hold buffers.
- pk_brx's worst setup path runs from the ``tb_realign`` port, with 500 ps of
  input delay, through the head control of the strobe queue into
  ``head_reg``.
- pk_range's setup slack at WC is small. Its worst path runs from the walk
  index to the update queue values, which are flops at 48 ONUs.
- pk_map and pk_csr have had three layout attempts each (known issues).

The layouts of pk_stat, pk_dba, the reduced pk_range and the reduced pk_mon
were made before the moved-bit tiles. Since the RTL of V16 (revision
a148485) the files of these four units have changed only in
``pk_ram_1r1w.v``, which gained the write-mask option, in
``pk_ram_tile_1r1w.v``, which now places the masked tile of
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
and 8 min). The four layouts
therefore stand for the current RTL, except that the layouts of pk_stat and
pk_range tie those 740 and 24 macro pins high.

The peak memory of detailed routing grows with the die area and the net
count, and detailed routing keeps a working grid per thread. The machine has
23 GB.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Nets
     - Die width
     - Threads
     - Peak memory
   * - pk_notice
     - before V18
     - 14,742
     - 79.8 um
     - 4
     - 5.2 GB
   * - pk_brx
     - before V17
     - 18,323
     - 82.6 um
     - 4
     - 6.9 GB
   * - pk_plan
     - before V15
     - 16,940
     - 110.7 um
     - 4
     - 7.2 GB
   * - pk_rpt
     - before V15
     - 32,279
     - 116.2 um
     - 4
     - 10.6 GB
   * - pk_dba
     - of V16
     - 27,332
     - 128.4 um
     - 3
     - 10.8 GB
   * - pk_stat
     - of V16
     - 14,337
     - 192.1 um
     - 3
     - 12.8 GB
   * - pk_mon, DEPTH 32
     - before V17
     -
     -
     - 4
     - 10.3 GB
   * - pk_csr, 4 slots at 40%
     - before V15
     - 44,798
     - 227.3 um
     - 4
     - 21.3 GB, ended at 70% of the first pass
   * - pk_map
     - pk_map unchanged since V10
     -
     - 314.3 um
     -
     - 18.3 GB, ended at about 10% of the first pass

Each row is the detailed routing step of one ``make pnr UNIT=<unit>`` run,
with the nets and die of that step's log and the peak memory of the flow's
log.

pk_map
~~~~~~

pk_map holds 64 register-file macros for the map ring and the record RAM.
Its setting in ``syn/config.mk`` is a macro halo of 4, 20% utilization and a
routing layer adjustment of 0.20. With it global routing finished with no
overflow, using 14.1% of the routing resources and 1,091,975 um of wire, on
a die of 314.3 x 314.3 um. Detailed routing reached 10.9 GB within 2
minutes, peaked at 18.3 GB and was ended by a memory guard at about 10% of
the first pass. The first run stopped in detailed placement, and the second
(halo 2, 25% utilization) left global routing with overflow after 22 of its
30 extra iterations. We plan fewer, wider macros, for example eight one-port
256 x 256 macros for the two rings, which shrinks the die and with it the
memory of the router.

Reduced units
-------------

pk_range, pk_mon and pk_csr are over 40,000 cells at full size, so
``syn/config.mk`` builds each at a reduced size for its layout run only, from
the same sources and SDC. ``make pnr UNIT=<unit>`` needs no extra arguments,
and ``make synth``, ``make elab``, ``make lint`` and every simulation build
the full size. No reduced unit is simulated as a whole, so the layouts show
area, timing and routability, not function. unit_range runs the window
search of pk_range alone at 48 ONUs.

- pk_range is built for 48 ONUs (``-D PK_UNIT_ONUS=48``, which sets
  ``PK_NUM_ONU``). The ONU number keeps its 8 bits, so every port except the
  three per-ONU vectors keeps its width and the pipelines are those of the
  full unit. The count must be a multiple of 16, the group count of the
  window search, and 48 is the largest one under 35,000 cells. Below 187 ONUs
  the EqD value RAM is built from flops, and below 65 the two update queues
  are too, so the reduced unit keeps one macro of seven (the discovery log).
- pk_mon is built with ``DEPTH 32`` (``VERILOG_TOP_PARAMS``), an
  expected-burst list of 32 entries instead of 64. The depth must be a power
  of two. Every size keeps the five register files, one 64x64 for the list
  payload and two 32x46 for each of the op and suspension queues, whose
  depth is fixed.
- pk_csr is built with 4 pinned slots instead of 32 (``-D PK_UNIT_PINS=4``,
  which sets ``PK_NUM_PINNED``). Slot numbers keep their 5 bits, and the
  register map keeps the words of all 32 slots, of which the missing ones
  read 0 and ignore writes. Only the four per-slot vectors (``cfg_pinned``,
  ``cfg_pin_onu``, ``cfg_pin_prof`` and ``cfg_pin_order``) narrow, with the
  slot registers and the slot state of the commit check. The count must be a
  power of two, because the slot passes of the check end on the bit above the
  slot number. Each slot costs about 840 cells, and 4 is the largest count
  under 40,000 cells. Fewer ONUs shrink pk_csr little, and at full size the
  pinned-slot table stays in flops (Pinned-slot table in the architecture).

The reduced pk_csr is laid out at 50% utilization with 2 threads, both set in
``syn/config.mk``. Its 18 RAM macros are 73% of the cell area. Its first run
(40%, 4 threads, RTL before V15) synthesized to 39,683 standard cells and had
a die 227 um wide. Global routing left no
overflow, used 14.8% of the routing resources and laid 595,720 um of wire,
more than three times that of pk_dba, most of it in port nets, buffered long
nets and the RAM data buses that cross the die. Detailed routing ran out of
memory at 21.3 GB. At 55% the clock tree step could not place two leaf clock
buffers in detailed placement (DPL-0036, 41,802 cells), and at 50% one (41,231
cells). ``scripts/pnr.sh`` still prints its own core count for this unit.

The cells below come from the synthesis step of the layout flow alone, for
example ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
UNIT=pk_range WORK_HOME=build/size/pk_range synth``. The other sizes were
given on the command line (``VERILOG_DEFINES="-D PK_UNIT_ONUS=128"``,
``VERILOG_DEFINES="-D PK_UNIT_PINS=8"`` or ``VERILOG_TOP_PARAMS="DEPTH
16"``), and an empty ``VERILOG_DEFINES=`` or ``VERILOG_TOP_PARAMS=`` gives
the full size. The pk_range and pk_mon cells are the count of the flow's
``synth_stat.txt``, which includes the macros. Every row is of the RTL before
V14, the pk_range rows with the window search fix and the pk_csr rows with
the slot option, except the pk_csr row of 128 ONUs, which is of the RTL
before V11.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Standard cells
     - Flops
     - Macros
   * - pk_range
     - 256 ONUs (full)
     - 49,721
     - 7,603
     - 7
   * - pk_range
     - 128 ONUs
     - 45,770
     - 8,476
     - 3
   * - pk_range
     - 64 ONUs
     - 37,425
     - 6,968
     - 1
   * - pk_range
     - 48 ONUs (layout)
     - 32,831
     - 6,118
     - 1
   * - pk_mon
     - DEPTH 64 (full)
     - 51,944
     - 7,493
     - 5
   * - pk_mon
     - DEPTH 32 (layout)
     - 29,852
     - 4,414
     - 5
   * - pk_mon
     - DEPTH 16
     - 18,843
     - 2,871
     - 5
   * - pk_mon
     - DEPTH 8
     - 12,854
     - 2,096
     - 5
   * - pk_csr
     - 32 slots, 256 ONUs (full)
     - 60,674
     - 9,225
     - 18
   * - pk_csr
     - 32 slots, 128 ONUs
     - 59,148
     - 8,967
     - 18
   * - pk_csr
     - 8 slots
     - 40,503
     - 6,087
     - 18
   * - pk_csr
     - 4 slots (layout)
     - 37,145
     - 5,570
     - 18
   * - pk_csr
     - 2 slots
     - 35,459
     - 5,313
     - 18

Gate-level checks
-----------------

``make gate`` builds the netlist of ``make synth`` in Verilator, with
functional models of the ASAP7 cells and the macro models of
``rtl/common/macros``, and runs strobe_short on it with the reference model
and scoreboard. Only the invariant checker is bound, because the other
checkers reach into units that the flat netlist no longer has. ``make
xcheck`` and ``make xcheck-gate`` run a plain Verilog testbench in Icarus
from X, with traffic on every port, and check every valid, ready, strobe,
irq and AXI response output in every cycle after reset. ``make xcheck`` runs
in CI.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - RTL
     - Result
   * - Netlist under strobe_short
     - ``make gate``
     - before V11
     - pass, 18 maps, 242 records and 194 strobes compared, 0 errors, 144
       receiver strobes on their words (build 875 s, run 976 s, 4.7 GB)
   * - Start from X, netlist
     - ``make xcheck-gate``
     - before V14
     - pass, 4,000 ``clk`` and 1,499 ``s_axil_aclk`` cycles (build 48 s, run
       493 s)
   * - Start from X, RTL
     - ``make xcheck``
     - of V16
     - pass, 20,000 ``clk`` cycles (29 s in the CI run)

Neither gate-level check has finished on a later netlist. Yosys now writes
the cell models from the flow's liberty files. ``make gate`` on the netlist
of ``make synth`` of the current RTL (283,164 cells) with these models
verilated the flat copy in about 8 minutes, with a peak of 6.1 GB in
``verilator_bin`` and 598 MB of C++. We ended its C++ build because the
machine ran out of memory beside the mutant run and a layout, so no
simulation ran. ``make xcheck-gate`` has not run with the new models.

CI time
-------

One ``bash .ci/run`` on a clean clone with an empty HOME, on a machine with
``nproc`` 8 (AMD EPYC), on the current RTL, beside a synthesis, four long
tests and two layouts. It stopped in the coverage report, because the test
plan did not yet list four cover points of the cutoff drop. We added them to
the plan (a document change) and ran ``make coverage-report`` on the same
data, which passed, and then ``make xcheck`` and ``make mutants JOBS=8`` in
the same clone. The steps therefore ran in two parts, and the whole-run time
below is their sum.

.. list-table::
   :header-rows: 1

   * - Step
     - Make target
     - Wall time
   * - Lint, both builds
     - ``make lint BUILD=full``, ``make lint BUILD=min``
     - 7 s and 5 s
   * - Elaboration, both builds
     - ``make elab BUILD=full``, ``make elab BUILD=min``
     - 7 s and 7 s
   * - Proofs (10), 2 jobs
     - ``make formal FORMAL_JOBS=2``
     - 106 s
   * - CI list of both builds, instrumented, with the coverage report (48
       runs, 48 passed), 8 jobs
     - ``make coverage JOBS=8``
     - 923 s for the runs
   * - Start from X, RTL
     - ``make xcheck``
     - 35 s
   * - Mutant table (51 rows) with its proofs beside the simulations
     - ``make mutants JOBS=8``
     - 985 s (41 killed, M11, M12, M16, M21, M42, M70, M71, M73, M74 and
       M78 proved equivalent, none waived or open)
   * - Whole run
     - ``bash .ci/run``
     - about 2,080 s (35 min) in two parts

The best whole-run figure as one run is 36 min 38 s, from a run on an
earlier revision with little else running. The generated C++ of the full top-level build is
28.7 MB (RTL before V11).
