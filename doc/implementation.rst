Implementation notes
====================

The block is synthesized whole for ASAP7 with the Yosys step of
OpenROAD-flow-scripts and timed with OpenSTA at the slow (WC) and fast (BC)
corners. We lay it out unit by unit, each unit as the top of its own flow
run, because the whole block is too large for one layout run. The three units
over 40,000 cells (pk_range, pk_mon and pk_csr) are laid out at a reduced
size.

Clocks and constraints
----------------------

``syn/constraint.sdc`` constrains pk_top and every unit laid out alone.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Ports
   * - ``clk``
     - 1,875 ps (533.33 MHz)
     - every port except those of ``s_axil_aclk``
   * - ``s_axil_aclk``
     - 5,000 ps (200 MHz)
     - the AXI4-Lite ports (``s_axil_*``) and ``irq``

Every port has a maximum and a minimum delay against its clock.

.. list-table::
   :header-rows: 1

   * - Top
     - Clock
     - Maximum delay
     - Minimum delay
     - Delays start at
   * - pk_top
     - ``clk``
     - 600 ps
     - 50 ps
     - the clock edge
   * - pk_top
     - ``s_axil_aclk``
     - 1,500 ps
     - 100 ps
     - the clock edge
   * - a unit
     - ``clk``
     - 500 ps
     - 20 ps
     - the clock pin of one of the unit's flops
   * - a unit
     - ``s_axil_aclk``
     - 1,500 ps
     - 100 ps
     - the clock pin of one of the unit's flops

The block ports leave 600 ps of the ``clk`` period to the logic outside. A
unit port meets a flop of a neighbouring unit, whose clock-to-output and wire
across the block take about 500 ps, and the minimum delays model the fastest
neighbour flop at BC. Integrators should note these points:

- The unit budgets are assumed, not derived from the block. A path between
  two units has not been timed through a layout.
- Unit port delays start at the clock pin of a flop of the unit (never a
  macro), so that they carry the insertion delay of the clock tree as a
  neighbour's flop would. Taken from the bare clock edge, the 20 ps minimum
  leaves unit inputs 170 to 300 ps short of hold once the tree is built.
  Before clock tree synthesis the clocks are ideal and the reference pin adds
  nothing.
- The clocks meet only at the first flop of each bit synchronizer and in the
  handshake payload, which is held stable from before the request until the
  acknowledge. Every path between the clocks is bounded to one ``clk`` period
  (1,875 ps) without clock latency, and hold checks between the clocks are
  dropped because the clocks have no fixed phase.
- The crossing exceptions are set between the clocks rather than on named
  flops, because synthesis names the payload flops after the ports they
  drive.

Synthesis and timing
--------------------

``make synth`` runs the synthesis step of the flow on pk_top with
``syn/config.mk`` in ``$(BUILDDIR)/synth``, with at most 4 cores. It clears
the results of an earlier run first, because the flow skips a step whose
outputs are newer than its inputs. OpenSTA then runs ``syn/sta.tcl`` on the
netlist at both corners, with ideal clocks and no wires. The reset nets
(``rst`` and ``s_axil_aresetn``) are not buffered before placement and are
timed as ideal nets. The ``s_axil_aclk`` slack includes the crossing bound.

The target fails when any of the four setup slacks (two clocks at two
corners) is negative. Hold is only reported, because before placement the
paths from flops into macro pins are a few picoseconds short, and the hold
repair of the layout fixes them. The worst setup path into each unit at WC is
written to ``$(BUILDDIR)/synth/sta/unit_paths_WC.rpt``.

``make synth SYNTH_HIERARCHICAL=1`` keeps the units apart, without
optimization across their boundaries, and prints the cells of each unit
(``scripts/synth_units.py``).

.. list-table::
   :header-rows: 1

   * - Setting in ``syn/config.mk``
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc``
   * - ``ADDER_MAP_FILE``
     - empty
   * - ``VERILOG_FILES``
     - ``rtl/pk_full.f`` without ``rtl/common/macros``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - every fake macro with a model in ``rtl/common/macros``
   * - ``CORNERS``
     - ``WC BC``, with the macro liberty files in both
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``

With ``-noabc`` Yosys leaves out its generic ABC pass, and the gates come
from the ABC mapping of the flow. The macro models in ``rtl/common/macros``
are for simulation only, and synthesis reads the liberty views instead. The
fake macros have one liberty view, which serves both corners, and no GDS.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth``
     - ``make synth SYNTH_HIERARCHICAL=1``, RTL of commit 5902ac7
   * - Standard cells (flops)
     - 289,686 (46,734)
     - 294,645 (46,379)
   * - Macros
     - 116
     - 116
   * - Area, standard cells and macros
     - 39,734 and 58,449 um2
     - 40,456 and 58,430 um2
   * - Worst setup slack, ``clk``, WC / BC
     - +186.2 / +896.7 ps
     - +235.4 / +1,028.9 ps
   * - Worst hold slack, ``clk``, WC / BC
     - 0.0 / -2.3 ps (80 endpoints)
     - 0.0 / -2.3 ps (84 endpoints)
   * - Worst setup slack, ``s_axil_aclk``, WC / BC
     - +1,624.7 / +1,755.6 ps
     - +1,599.5 / +1,744.0 ps
   * - Worst hold slack, ``s_axil_aclk``, WC / BC
     - +100.2 / +48.9 ps
     - +100.2 / +48.9 ps
   * - Wall time
     - 28 min 40 s, beside three unit layouts and simulations
     - 7 min 58 s

The worst ``clk`` path of ``make synth`` runs in pk_map, from the word count
of its serializer to the CRC register (+186.2 ps at WC). The 80 hold endpoints under 0 ps at BC are all write
data pins of register-file macros. The hierarchical run and the cells of each
unit below were not repeated on this revision, so they are of the RTL before
V26 to V33.

The cells of each unit from ``make synth SYNTH_HIERARCHICAL=1`` are listed
below. The top row holds the logic of pk_top itself together with the modules
that the flow does not keep apart, which are those under 1,000 NAND2
equivalents on ASAP7 (u_ctx_arb among them).

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Flops
     - Macros
     - Cell area (um2)
     - Macro area (um2)
   * - u_csr
     - 64,372
     - 9,748
     - 18
     - 8,696
     - 14,617
   * - u_map
     - 12,669
     - 1,517
     - 8
     - 1,571
     - 22,000
   * - u_stat
     - 9,117
     - 1,354
     - 28
     - 1,201
     - 7,705
   * - u_range
     - 50,694
     - 7,605
     - 7
     - 6,853
     - 1,734
   * - u_mon
     - 52,723
     - 7,498
     - 5
     - 7,253
     - 559
   * - u_dba
     - 25,735
     - 6,375
     - 8
     - 4,271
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
     - 11,372
     - 1,228
     - 8
     - 1,354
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
     - 294,645
     - 46,379
     - 116
     - 40,451
     - 58,447

Macros
------

The RAM wrappers build arrays of up to 4,096 bits from flops and tile larger
ones from the fake macros of the platform with the smallest total area.
1R1W arrays are placed on the register files (``fakeregfile_*``), which have a
bit write mask, and one-port arrays on the ``fakeram`` macros. pk_fifo and the
moved bits of pk_rpt set the flop limit to 0 and are always tiled.

Where a word is narrower than the columns of its tiles, the bits above it are
padding. The wrapper ties the write mask of the padding bits low and never
reads them. Examples are the read-modify-write table of pk_stat (96-bit
entries on two 64-bit columns) and the discovery log of pk_range (22-bit
words on a fakeregfile_32x46).

The frame ring of pk_map is eight fakeram7_256x256, one per slot for the
records and one per slot for the bursts. Rows are written whole, which
needs no write mask. The macros are placed directly with
``pk_ram_tile_1p``, because the area pick of ``pk_ram_1p`` would take two
fakeram_256x128 per slot. Those have the same liberty area but take more of
the core once each has its halo, and the serializer needs the one-cycle read
of the bare macro to keep two row buffers.

Layout
------

``make pnr`` runs the flow from synthesis to the finished layout once per
unit, with the unit as the top, in ``$(BUILDDIR)/pnr/<unit>``. ``PNR_UNITS``
lists all twelve units, and ``make pnr UNIT=<unit>`` runs one. Each run starts
from an empty work folder, and a rerun of one unit leaves the others alone.
The flow gets ``PNR_CORES`` cores (by default ``nproc``), at most 4.

After the last step, ``syn/pnr_corners.tcl`` writes the worst setup and hold
slack of each clock at WC and BC from the final database, and the count of
signal nets without a wire. ``scripts/pnr_report.py`` prints them as one row.
A unit passes when every net is routed, the router reports no DRC violation
and no slack is negative at either corner. The run time it prints is the sum
of the step times in the flow logs.

Detailed routing keeps a working grid per thread, and its memory grows with
the die area and the net count. Detailed routing of the largest units needs
about 20 GB.

Settings per unit
~~~~~~~~~~~~~~~~~

Every unit but pk_csr has a placement density of 0.60, and pk_csr has 0.56. Any other top, pk_top included,
gets 40% utilization, a 2 um halo and a hold margin of 10 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Core utilization
     - Macro halo (um)
     - Hold margin (ps)
     - Other settings
   * - pk_tbase
     - 40%
     - 2
     - 10
     - none
   * - pk_rpt
     - 40%
     - 2
     - 50
     - none
   * - pk_ctx
     - 30%
     - 2
     - 10
     - none
   * - pk_stat
     - 25%
     - 4
     - 10
     - none
   * - pk_notice
     - 40%
     - 2
     - 10
     - none
   * - pk_map
     - 40%
     - 4
     - 50
     - ``ROUTING_LAYER_ADJUSTMENT = 0.20``
   * - pk_plan
     - 35%
     - 2
     - 10
     - ``VERILOG_TOP_PARAMS = PIN_WAIT 1``
   * - pk_brx
     - 40%
     - 2
     - 10
     - none
   * - pk_dba
     - 40%
     - 2
     - 10
     - none
   * - pk_range
     - 40%
     - 2
     - 50
     - ``VERILOG_DEFINES = -D PK_UNIT_ONUS=48``
   * - pk_mon
     - 40%
     - 2
     - 10
     - ``VERILOG_TOP_PARAMS = DEPTH 32``
   * - pk_csr
     - 40%
     - 2
     - 10
     - ``VERILOG_DEFINES = -D PK_UNIT_PINS=4``, ``NUM_CORES = 2``, ``PLACE_DENSITY = 0.56``

The settings have these reasons:

- Units with many macros get a lower utilization to leave channels between
  the macros (pk_ctx, pk_plan and pk_stat).
- pk_stat needs a halo of 4 um at 25%. A halo of 2 um at 30% leaves cells
  between two register-file tiles in detailed placement (DPL-0036), and a
  halo of 6 um finds no macro tiling (MPL-0003).
- pk_map has a halo of 4 um and a routing layer adjustment of 0.20 against
  the flow's 0.5, which leaves global routing more of each layer around its
  ring macros.
- pk_plan waits for pinned grants, as it does in pk_top with pk_notice built
  in.
- pk_csr runs at 40% because at 50% and 55% the clock tree step cannot place
  its leaf buffers (DPL-0036). Its detailed routing runs out of memory with 4
  threads (21.3 GB) and fits with 2. The setting is an ``override`` because
  ``scripts/pnr.sh`` sets ``NUM_CORES`` on the command line. At a density of
  0.60 the incremental global route after its hold repair stopped with
  GRT-0183 (heap underflow in 3D maze routing), and at 0.56 it completes.
- The reduced sizes of pk_range, pk_mon and pk_csr are described under
  Reduced units.

Hold margins
~~~~~~~~~~~~

Hold is repaired to a margin of 10 ps rather than to zero, because the
incremental global route and detailed placement after the repair can give a
few picoseconds back. pk_rpt, pk_range and pk_map have a margin of 50 ps. In
these units a port or flop drives a macro pin directly, and because a fake
macro has one liberty view for both corners, such a path loses about 30 ps of
hold from WC to BC. With the margin of 10 ps they end short of hold at BC.

.. list-table::
   :header-rows: 1

   * - Unit
     - Hold slack at BC with 10 ps
     - Endpoint
   * - pk_rpt
     - -9.8 ps
     - write data pin of a FIFO macro, fed from ``tb_frame``
   * - pk_range, 48 ONUs
     - -1.2 ps
     - read address pin of the discovery log
   * - pk_map
     - -10.7 ps
     - write data pin of a ring macro, fed from the gather register

Results
~~~~~~~

Each row is one ``make pnr UNIT=<unit>`` run. Cells are the standard cells
of the finished layout without fillers, and the run time goes with the
number of threads of the run.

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
   * - pk_tbase
     - 1,745
     - 0
     - 211 / 0
     - 45%
     - +444.9 ps
     - +39.2 ps
     - +681.6 ps
     - +32.4 ps
     - 0
     - 6 min, 2 threads
   * - pk_rpt
     - 24,374
     - 6
     - 3,097 / 1,328
     - 43%
     - +560.2 ps
     - +74.6 ps
     - +833.6 ps
     - +44.9 ps
     - 0
     - 152 min, 2 threads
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
   * - pk_stat
     - 23,575
     - 28
     - 1,789 / 7,865
     - 27%
     - +466.4 ps
     - +56.4 ps
     - +904.9 ps
     - +25.5 ps
     - 0
     - 33 min, 3 threads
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
   * - pk_map
     - 28,878
     - 8
     - 2,473 / 22,344
     - 41%
     - +20.9 ps
     - +99.5 ps
     - +621.4 ps
     - +44.3 ps
     - 0
     - 65 min, 4 threads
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
   * - pk_dba
     - 27,596
     - 8
     - 4,443 / 2,247
     - 42%
     - +360.5 ps
     - +9.3 ps
     - +904.1 ps
     - +10.9 ps
     - 0
     - 38 min, 3 threads
   * - pk_range, 48 ONUs
     - 35,783
     - 1
     - 5,086 / 102
     - 42%
     - +61.2 ps
     - +84.2 ps
     - +741.9 ps
     - +22.7 ps
     - 0
     - 83 min, 4 threads
   * - pk_mon, DEPTH 32
     - 30,752
     - 5
     - 4,263 / 643
     - 41%
     - +194.2 ps
     - +10.8 ps
     - +836.3 ps
     - +11.3 ps
     - 0
     - 35 min, 4 threads
   * - pk_csr, 4 slots
     - 47,642
     - 18
     - 6,003 / 14,888
     - 41%
     - +442.2 ps
     - +45.5 ps
     - +744.8 ps
     - +5.3 ps
     - 0
     - 134 min, 2 threads

Every row but those of pk_csr and pk_map is of the RTL of this revision.
V32 and V33 of the design review changed pk_rpt, pk_csr and pk_map, and
pk_rpt was laid out again. The layouts of pk_csr and pk_map of this RTL did
not finish (Known issues), so their rows are of commit 50c94cb. The pk_rpt run
overlapped those two and ``make synth``, and its detailed routing was
stopped for about 20 min so that pk_map's could run in memory, which its 152 min
include. The RTL of
pk_csr_table, pk_csr_axil, pk_map, pk_range, pk_range_upd and pk_tbase
changed with V26 to V31, and those units were laid out again then. pk_tbase
differs from the RTL it was laid out from in comments only
(``scripts/equiv_rev.sh c69b558 pk_tbase``). The pk_map and pk_range runs
overlapped, and the detailed routing of pk_range was held for 21 min of its
83 min until that of pk_map had ended. pk_map itself was held for about
3 min of its 65 min, and both ran beside simulations. pk_csr ran alone, and
the machine held at most 22.2 GB of its 24 GB during its detailed routing.

``scripts/equiv_rev.sh <revision> <unit> <build dir>`` proves with Yosys that
a unit, elaborated as the synthesis step of the flow does and with its macros
as black boxes, gives the same outputs and macro inputs at another revision
as in the working tree, from equal register states.

Reduced units
-------------

pk_range, pk_mon and pk_csr are built at a reduced size for their layout run
only, from the same sources and SDC. ``make pnr UNIT=<unit>`` takes the
setting from ``syn/config.mk``, and ``make synth``, ``make elab``, ``make
lint`` and the top-level tests build the full size. No reduced unit is
simulated as a whole, so these layouts show area, timing and routability,
not function. Only the window search of pk_range runs at 48 ONUs, in the unit
test range_search_48.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full size
     - Layout size
     - Setting
     - Standard cells of the layout
   * - pk_range
     - 256 ONUs
     - 48 ONUs
     - ``VERILOG_DEFINES = -D PK_UNIT_ONUS=48``
     - 35,455
   * - pk_mon
     - 64 list entries
     - 32 entries
     - ``VERILOG_TOP_PARAMS = DEPTH 32``
     - 30,752
   * - pk_csr
     - 32 pinned slots
     - 4 slots
     - ``VERILOG_DEFINES = -D PK_UNIT_PINS=4``
     - 47,410

The cell counts are those of the finished layouts above. The full-size
units are in the table of ``make synth SYNTH_HIERARCHICAL=1``.

- pk_range is about 50,000 cells at 256 ONUs. It keeps the 8 bits of the ONU
  number, so every port except the three per-ONU vectors keeps its width and
  the pipelines are those of the full unit. The count must be a multiple of
  16, the group count of the window search. Below 187 ONUs the EqD value RAM,
  and below 65 the two update queues, fall under the flop limit of the RAM
  wrappers and are built from flops. The reduced unit keeps one macro of
  seven (the discovery log).
- pk_mon's list depth must be a power of two, and 64 entries are over 40,000
  cells. Every size keeps the five register files, whose depth is fixed for
  the op and suspension queues. The 32 entries are too few for the densest
  burst pattern of the tests (53 at the peak of mon_dense).
- pk_csr keeps the 5-bit slot number and the register words of all 32 slots,
  of which the missing ones read 0 and ignore writes. Only the four per-slot
  vectors narrow, with the slot registers and the slot state of the commit
  check. The count must be a power of two. Each slot costs about 840 cells,
  and 8 slots are over 40,000. Fewer ONUs would shrink pk_csr little, because
  the pinned-slot table stays in flops.

Gate-level checks
-----------------

``make gate`` builds the netlist of ``make synth`` (``NETLIST``) in
Verilator, with cell models that Yosys writes from the WC liberty files of
the flow and the macro models of ``rtl/common/macros``, and runs strobe_short
on it with the reference model and scoreboard. Only the invariant checker is
bound, because the other checkers bind to units that the flat netlist no
longer has. ``make xcheck-gate`` runs the start-from-X testbench in Icarus on
the same netlist and checks every valid, ready, strobe, irq and AXI response
output in every cycle after reset. ``make xcheck`` runs that testbench on the
RTL for 20,000 ``clk`` cycles in CI.

The results below are of the netlist of ``make synth`` of this revision,
given with ``NETLIST`` set to its ``1_2_yosys.v``.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Netlist under strobe_short
     - ``make gate``
     - pass: 144 strobes of 48 bursts on their words, 18 maps and 242 records against the model, 0 errors, 29 min beside ``bash .ci/run``
   * - Start from X, netlist, 4,000 ``clk`` cycles
     - ``make xcheck-gate``
     - pass: 4,000 ``clk`` and 1,499 ``s_axil_aclk`` cycles checked after reset, 41 min beside unit layouts

CI time
-------

``bash .ci/run`` installs what it needs and then runs the steps below. The
times are those the script prints in one run on a clean clone with an empty
``HOME``, on a machine with 8 cores, with ``make gate`` beside it in its
first 29 min.

.. list-table::
   :header-rows: 1

   * - Step
     - Make target
     - Wall time
   * - Lint, both builds
     - ``make lint BUILD=full``, ``make lint BUILD=min``
     - 9 s and 6 s
   * - Elaboration, both builds
     - ``make elab BUILD=full``, ``make elab BUILD=min``
     - 9 s and 10 s
   * - Proofs, 2 jobs
     - ``make formal FORMAL_JOBS=2``
     - 173 s
   * - CI list of both builds with the coverage report, 8 jobs
     - ``make coverage JOBS=8``
     - 2,155 s
   * - Start from X, RTL
     - ``make xcheck``
     - 54 s
   * - Mutant table with its proofs, 8 jobs
     - ``make mutants JOBS=8``
     - 1,467 s

The whole run took 3,895 s (64 min 55 s) against the half hour aimed at
(known issues). The CI list runs only instrumented, in the coverage step, so
lint, elaboration and the CI list took 2,189 s (36 min 29 s) against the ten
minutes aimed at for them. The run on the revision before, with no gate run
beside it, took 1,942 s, of which 1,036 s for lint, elaboration and the CI
list. The larger unit benches of pk_csr and pk_rpt also lengthen the
coverage and mutant steps.
