Verification
============

The block is verified at two levels. The hardest units (pk_dba, pk_ctx and
pk_plan) and every other unit have a testbench of their own in ``dv/unit``. The
top-level testbench in ``dv/tb`` drives ``pk_top`` through its ports only and
compares every map record and every strobe with the transaction-level reference
model in ``dv/model/pk_ref_pkg.sv``. The model and the top-level tests take
their behaviour from the specification alone, without reference to the RTL.
Expected values come from the model, from the specification or from an
independent model inside a unit testbench, never from the design.

Every test runs with assertions on, a cycle watchdog, a fixed seed and random
initial state of the RAM models (``+verilator+rand+reset+2``). The bound
checkers in ``dv/checkers`` hold the protocol rules of the common cells and of
each unit, and ``pk_inv_chk`` holds the invariants of the whole block.
The pk_brx_queue checker also asserts that each of the three strobe queues
reads every burst of a frame whose map pk_map delivers unaborted, unless a
slip or reset comes first (``a_delivered_not_passed``,
``a_delivered_not_skipped`` and ``a_delivered_read``).
Every top-level simulation of the RTL also fails when a cutoff comes while
pk_range still holds a changed ONU of a swap in its update queues. It fails as
well when the scan of a swap outlasts the swap hold, because the cutoff then
waits for the scan and the model does not follow that wait. Both checks are
kept in ``dv/tests/commit_cutoff.sv`` and read signals inside the block, so
the gate-level run leaves them out.

The scoreboard keeps its own copy of the time base and, like the block, acts on
a frame strobe in the cycle after it. A report, notice, map beat or receiver
strobe in the strobe cycle is therefore judged against the flywheel time, and a
slip discards the planned maps and the expected strobes from the next cycle on.
A test can also have the model plan the free run after ``rst``. The first
alignment then keeps the frames planned in it, the expected strobes move to
the new count, and a strobe whose word the new count has passed is dropped
and counted as late, in the scoreboard and in the burst-receiver model alike.

A cutoff that comes while a run is in progress waits in the model for that run,
and a newer cutoff that comes before the run ends replaces it. The model does
not see when a run ends, so a test that makes two cutoffs within one run gives
it the shortest and the longest run in cycles (``run_min`` and ``run_max``,
2,000 and 6,000 in realign_twice). A cutoff that comes between the two bounds
of the run ahead of a kept one is reported as not modelled. A kept cutoff's
run starts at the header of its map or at the next cutoff, whichever comes
first. The model copies the active tables and the grant-enable vector at the
kept cutoff and plans its run from that copy, so a swap that comes before the
run starts changes only the later runs and reports. A kept run whose frame a
slip discarded opens no map and takes no EqD update from the queue. Every other test leaves both bounds at 0, so each run starts at its own
cutoff, which gives the same maps while no second cutoff comes within a run.

Running
-------

``make test TEST=<name> SEED=<n> BUILD=full|min`` runs one test. ``make test``
runs the CI list of ``dv/ci.list`` and ends with the tally line. A list run
takes the seed of each row of ``dv/ci.list``, which is 1 for every run except
saturate_64 (7) and model (3), and a single test takes ``SEED`` (1 by default).
``dv/tests.list`` gives each top-level test its cycle watchdog, from 2,000,000
to 16,000,000 cycles. A test listed
in ``dv/known_failures.list`` still runs, is reported, and does not fail the
tally. Every such test is also listed in ``doc/known_issues.rst``.

``make test-both`` runs the CI list of both builds in one run. ``.ci/run``
runs the same list once, instrumented, through ``make coverage``, whose run
decides the tests and feeds the coverage report. The list runs ``JOBS`` tests at a time, by default one per core
(``nproc``). The simulator of each build is compiled once, with all jobs,
while the unit tests start beside it on one core each, and the top-level
tests of that build share the binary. A binary is compiled again only when a
source or a build option has changed. Compiled objects are cached by ccache
when it is installed. Every generated file of a top-level build is compiled
on its own (``--output-groups 0``). ``dv/tb/cxx_front.sh`` compiles a file that
holds only the initial processes of the tests without optimization, because
those run once, and every other file at -O2. The longest tests of the CI list
start first.

The CI list runs at least one top-level test of every feature, and the long
list (``make test-long``, ``make test-long-both``) runs the tests of many
frames and allocations. Where a feature's top-level test is long, the CI list
runs a short form of it: a test of its own name whose task runs the long
test's body with fewer ONUs or frames. It runs the usual environment, so the
scoreboard still compares every record and strobe with the model.

.. list-table::
   :header-rows: 1

   * - Feature
     - CI tests
     - Long tests
   * - DBA passes, polling, surplus and the record limit
     - poll_zero, surplus_capped
     - saturate_64, share_1024, rotation_512, map_deadline
   * - Reports, their drops and the backlog estimate
     - report_full, report_drop
     - report_return
   * - Map output, deadline and abort
     - map_backpressure
     - map_deadline
   * - Receiver strobes
     - strobe_cross
     - strobe_short
   * - Slips and realigns
     - strobe_passed (first alignments after ``rst`` only), slip_burst
     - strobe_realign, strobe_passed, realign_busy, realign_backlog,
       realign_twice, realign_deadline, cutoff_drain, slip_burst,
       run_kept_swap
   * - Commits and the commit check
     - commit_traffic, commit_range_fit, commit_index, commit_profile_index,
       commit_window_read
     - commit_flag_clear, commit_records, admission_pinned, cutoff_swap
   * - Resets of either domain
     - reset_rst, reset_axi, reset_axi_inflight, reset_axi_write
     - range_rst, notice_reset
   * - Discovery, ranging and drift correction
     - range_short
     - range_drift, range_max, range_again, range_log, range_rst,
       range_split, range_frame_end, range_slip, range_slip_realign,
       range_slip_twice
   * - Suspension, missing bursts, unmatched delimiters and rogue energy
     - drift_window, rogue_early
     - drift_window, drift_midburst, mon_dense
   * - Swaps with CUTOFF 0 and with moved allocations
     - swap_move, swap_keep, swap_realign_eqd
     - swap_deadline, swap_move, swap_keep, swap_all, commit_cutoff,
       swap_update_order, swap_realign_eqd, swap_realign_load,
       run_enable_swap
   * - Notices and pinned grants
     - notice_short (both builds)
     - notice_load, notice_late, notice_corner, notice_reset, notice_qw,
       notice_expired
   * - Statistics
     - stat_counts
     - stat_counts, stat_saturate
   * - Register periphery and flags
     - smoke, regs_reset (both builds)
     - regs_reset
   * - Build options of the min build
     - min_options, notice_short
     - min_options

The long list was not run whole on this revision. Its last whole run passed
78 of 78 on the revision before (``make test-long-both JOBS=3``). On the RTL
of this revision these long-list tests passed in the full build, each on its
own with seed 1: run_enable_swap, run_tables_swap, run_kept_swap and
cutoff_swap. On the RTL before its last pk_rpt and pk_map change (recording a
run of the old bank as old, clearing the send queue) smoke, swap_realign_eqd,
swap_realign_load, realign_twice, realign_busy, realign_deadline, cutoff_drain
and swap_keep passed as well. The CI list runs in ``bash .ci/run``.

The simulator build and each top-level test print their wall and CPU time,
and the list run repeats them in its result lines. Most of the CI time is the
two simulator builds, and their time follows the size of the generated C++.
Verilator copies a task into every place it is called, so the top-level
testbench keeps its most frequent calls small. The register accesses run in
two processes of their own, one for writes and one for reads, which also check
the response, and a test that cannot reach the register port any more is
ended by one process. Otherwise each of the over a thousand register accesses
of the tests would carry a copy of the whole access and of the end-of-test
checks, which would make up more than half of the generated code.

Every unit test, and the self-test of the reference model (``model``), is
described by lines of ``dv/unit/units.list`` and built and run by
``scripts/unit.sh``. A line names the test, its kind, the testbench top, the
results the testbench prints, and the files it needs:

.. code-block:: text

   unit_ctx     sim     tb_ctx     ctx      dv/checkers/pk_common_chk.sv dv/checkers/pk_common_bind.sv dv/checkers/pk_ctx_chk.sv dv/unit/ctx/tb_ctx.sv

RTL modules are found in ``rtl/units`` and ``rtl/common`` by their file names,
so a line names only the testbench, its packages and the checkers to bind. The
testbench is run once for each result, with ``+TEST=<result>``, ``+seed=<n>``
and ``+SEED=<n>``, Verilator's random initial state and the same seed. A
result passes when the simulator exits with status 0, the log holds
``PASS <result>``, and it holds no ``FAIL`` line, no ``%Error`` and no failed
assertion. The test passes when every result of every line passes. Lines with
the same top, files and options share one build.

To add a unit test, we add its line to ``dv/unit/units.list`` and a row with
its seed to ``dv/ci.list``. Nothing else is needed. Options starting with
``-`` go to Verilator, options starting with ``+`` go to the simulation, and a
``-W`` option replaces the default warning options (``-Wno-fatal -Wno-lint
-Wno-style``), so ``-Wwarn-WIDTH``, which Verilator enables anyway, builds with
Verilator's own warnings, all fatal. A ``lint`` line runs ``verilator -Wall`` on one module, and a
``script`` line runs a script of its own that prints a ``PASS`` line for each
result (``dv/unit/common/cells.sh``, the lint and macro mapping checks of the
common cells).

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - unit_common
     - RAM wrappers against a behavioural array at flop and tiled sizes,
       with whole-word writes and with narrow writes through the bit write
       mask (one bit, as the moved bits of pk_rpt, and four bits), the
       FIFO in both forms under random push and pop with resets, and the
       handshake crossing between 200 MHz and 533.33 MHz with resets of either
       side alone. The FIFO proofs of ``make formal`` cover its RAM form at
       32 x 17
   * - unit_csr
     - register reset values, W1C flags and counters meeting their clearing
       write, the table window, commit pass and swap at the superframe start,
       every refusal code, the TIMELINE span at its bound for CUTOFF 0, 2,047,
       2,048 and 3,000, SLVERR cases and each reset alone, blocks sharing a
       FIRST in consecutive ONUs, six shapes of overlapping blocks for the
       REFUSE.INDEX of ALLOC_RANGE, a reset in the SLA pass of a check, the
       order and overlap of 32 pinned slots, AXI responses held while
       BREADY and RREADY stay low, and the wait of shadow writes and active
       reads under the densest DBA reads of a run. A last segment drives
       ``run_bank`` and ``bank_hold`` as pk_rpt does for runs and kept
       cutoffs across a swap. Every DBA read must return the entry of the
       run's own bank, no write may reach that bank and CTRL.COMMIT must stay
       1 while ``bank_hold`` is high, copy-back must then refill the shadow
       bank, and the ``run_*`` registers must follow the run's bank in every
       cycle. The registers of the commit check's budget block are compared
       every cycle with a second copy started from other random values
   * - unit_ctx
     - random report, ONU and debug ops against a reference array, forwarding
       of back-to-back ops, DBA passes with debug reads in the gaps, history
       entries taken only when marked and holding the expected tag, monitor
       ops against the modify rule of ``pk_mon_op``, and ONU debug reads that
       show only the fields of the entry, also right after a one-sample drift
       block has closed
   * - unit_rpt
     - every drop cause and its order, reports at the cutoff cycle, the drain
       before the run, the hold until the run ends, a full FIFO with nothing
       lost, and the history marks of each report against a record of the
       last six runs and their grant-enable vectors. Every cycle the run's
       vector, bank and ``bank_hold`` are checked against the cutoff that
       each run took them from, with the bank flipped while idle, in a drain,
       in the hold before ``dba_done`` and while a cutoff is kept, and a run
       that plans from the bank of before a swap must count as old. 16 swaps fall at random
       in the report stream, the drain and the run, each one cycle after a
       frame step, each moving allocations to other ONUs or changing their
       EN and moving ONU blocks, with the moved bits written as pk_csr
       writes them. A lookup reads the SLA bank of its granted cycle, and the
       marks must follow the swap rule of Backlog estimate by the frame of
       acceptance. The test also fails when fewer than 20 marks are dropped
       by a swap, fewer than 20 are kept over one or fewer than 10 swaps
       happen. The case rpt_keep takes two swaps, the first keeping one
       allocation, moving another to a new ONU and moving a third one's block,
       the second moving the kept one and keeping the moved one, and requires
       two marks for each kept allocation and none for the others. The random
       table changes of its swaps leave allocations 1 to 3 and the blocks of
       ONUs 5 to 9 alone, so a dropped history has only the cause the case
       sets. rpt_keep fails at seeds 1, 2 and 7 on copies of pk_rpt that
       ignore the moved bit, read the moved bits of the other bank, or let a
       moved block of any ONU drop the history
   * - unit_range
     - preset-mode entry, delivery and abort of the EqD map, an unchanged
       preset ONU across a later swap, grant enables sampled at the cutoff,
       and a swap that replaces queued updates at the buffer head, in the
       buffer, in the fetch pipeline and in the FIFO, which must keep their
       places. ``range_swap_busy`` is compared in every cycle with its rule
       (high in the cycle after ``cfg_swap`` and while a changed ONU of a swap
       has had no table read answered since), and the test fails when it
       rises fewer than three times or is high for fewer than 300 cycles in
       all
   * - unit_range (EqD updates)
     - pk_range_upd alone against a model of the EqD values: writes to four
       busy ONUs that meet their queued updates in the fetch pipeline and in
       the output buffers, the map window and ``eqd_ready`` stalling the
       output, updates dropped when their ONU is no longer wanted, and held
       updates that stay at the head
   * - unit_range (window search)
     - the two candidate searches of pk_range_win against the lowest waiting
       ONU from the start pointer and over all, with one to four ONUs waiting
       at each of 3,000 cutoffs and every window cancelled by a slip, at 256
       ONUs and at the 48 of the reduced layout (``-D PK_UNIT_ONUS=48``)
   * - unit_dba
     - runs against an independent model of the DBA arithmetic, every beat,
       context, event, share and rotation compared after each run. The cases
       are many consecutive runs of random tables, reports and capacities
       (random), 64 saturated ONUs at 88% payload or more (sat64), the
       overhead of the waiting ONUs above the capacity left (ovh_exceed),
       zero open weight (zero_div), 1,024 backlogged allocations and the
       512-record limit with a moving rotation (rec512), polling of zero
       estimates (zero_est_poll), stale estimates set to 0 (stale), a capped
       allocation whose neighbour gets no more than the others (capped), the
       granted words and the cut event at seven capacities around the edges
       of a cut (cap_edges), and several pinned grants to one allocation,
       back to back and apart (pin_repeat)
   * - unit_plan
     - burst merging and placement against an independent placement model,
       with and without pinned bursts and quiet windows, and the kept pinned
       grants. Slips come between the cutoff and ``run_start``, with the
       cutoff, before and in the cycle the observation step ends, in the EqD
       window and during placement. Two of them also carry the next cutoff,
       and a run without a slip follows each. Three runs see a later cutoff
       that pk_rpt keeps between ``run_cutoff`` and ``run_start``: with the
       slip of a realign, without a slip, and with a slip and then a cutoff
       that replaces it (``cutoff_drop``). Each run must carry the frame of
       its own ``run_cutoff``, and the next run plans the kept cutoff. In
       these three runs a window list of the newer cutoff is on offer, and
       they must not take it, so they plan without quiet windows, while the
       next run must take its own list. Every other run must take each beat
       of its list once
   * - unit_map
     - CRC-32, frame order, a DEADLINE event for every undelivered frame,
       abort at the abort point, slot states, slip, framer backpressure,
       descriptor and record reads of the ring, partial last rows of both
       rings, statistics reads of the slot being written (held by the row
       write, which never waits), a flush with a row read in flight, and two
       maps at one beat a cycle
   * - unit_map_late
     - a map opened in the last cycle of frame T - 2 is live and one opened
       from frame cycle 0 of T - 1 is dead (header and aborted trailer,
       MAP_ABORT, slot dead), and DEADLINE events for maps opened after
       DEADLINE, held at the framer, taken in the DEADLINE cycle or the cycle
       before, and never opened. In map_late_free the time base slips in frame
       cycle 0, steps a frame in mid-frame as a realign does, and a trailer is
       held into frame T + 2, and every slot two to four frames behind must
       be empty once it is out of the send queue. In map_late_far seven slips
       in a row take the frame number six past a map held at the framer,
       whose slot must show empty while it is queued and be freed once its
       trailer is taken. In map_late_slip_end a trailer taken in the cycle of
       a slip must end its map as not sent, and one taken a cycle before as
       delivered
   * - unit_tbase
     - the three frame phases, lock, missing strobe, slip and realign in the
       cycle after the strobe, strobes in consecutive cycles and one cycle ahead
       of word 0, cutoff and deadline pulses (also at 0), snapshots around
       strobes, and twenty realigns in lane 1 in a row. Every cutoff is
       compared with a model of the swap hold and of ``range_swap_busy``.
       Three swaps move CUTOFF from 50,000 to 0, to 1,000 and back to
       50,000, each with ``range_swap_busy`` falling inside the hold, and the
       first two swap frames take their cutoff at the hold.
       In segment 6 a realign comes about 200 cycles after a swap at CUTOFF
       1, and the frame it enters must take its cutoff 2,048 cycles after the
       start of the swap frame. A second swap meets a realign as well, with
       ``range_swap_busy`` high until 2,600 cycles after the swap, and the
       cutoff must wait for it past the hold. A third swap frame is entered
       by a realign 2,000 cycles early, and a fourth swap meets a realign
       after the hold while ``range_swap_busy`` is still high. The test fails
       when it sees fewer than seven swaps, fewer than three cutoffs at the
       hold of a swap frame, no cutoff at the hold after a realign, fewer
       than two cutoffs that waited for ``range_swap_busy`` or no swap frame
       entered by a realign
   * - unit_brx
     - strobes on their words and lanes, leads across a frame boundary, dead
       frames skipped, slip, and in brx_realign the first alignment after
       reset in either lane with strobes queued on both sides of it, which
       fire on both lanes of the cycle after the realign or are dropped as
       late
   * - unit_brx_edge
     - strobes in the realign cycle of a first alignment, on its new word
       (with the next one in lane 1 of the cycle after it) and due on the old
       count
   * - unit_brx_slip
     - a slip strobe in either lane a few thousand cycles after a first
       alignment in either lane. Every kind has strobes up to the slip cycle,
       which fire, and then either a strobe due on the old count in the
       realign cycle or one on the word of that cycle in the new frame. The
       test fails when any strobe of the frames planned before the slip fires
       after the slip cycle or counts in BRX_LATE
   * - unit_brx_passed
     - a first alignment in either lane with 1 to 11 strobes of each kind
       that the new time has passed (1 to 10 of frame 0 after the strobe
       cycle and, for about half of the kinds, one two words before the
       realign word) ahead of a strobe on the word of the realign cycle,
       which must fire there in lane 0 while only the passed ones count in
       BRX_LATE. The strobes after it follow bursts of 10 to 14 words, each
       up to 8 words early, as the commit check allows, from two words after
       the realign word on
   * - unit_notice
     - notices at nine in ten cycles against a model of the store and the
       read-out: every miss cause, back-to-back notices to one cell, demand
       saturation, the horizon edges, a notice in the cycle before the cutoff,
       slots reassigned by table changes, skipped cutoffs, ``rst`` in the
       read-out and in mid-traffic, the ready rule and the pinned grant list
   * - unit_mon
     - pk_mon and pk_ctx_arb against a transaction model of the monitor over
       eight frames of random bursts and windows: matching with overlapping
       and frame-crossing lock windows, windows of two parts answered on both
       sides of the frame end, second and stray delimiters, drift
       blocks, corrections and their release, window and missing-run
       suspensions, received-burst events, rogue words in total and per frame
       with energy inside the drift margin before and after an extent (both
       counted and required), a slip that drops bursts already fed, ranging ops sharing
       the context port, and the same run with ``ROGUE_EN = 0``
   * - model
     - the reference model against cases worked out from the specification
       (test_model): the map CRC, fixed, assured and surplus grants, the
       record limit, polling and stale estimates, zero open weight, reports
       at the cutoff and the history tags, every rule of the commit check,
       notices and pinned grants, a kept cutoff that a newer one replaces,
       ranging with a grant at the frame end, the history over a swap and
       the rogue margin. The scoreboard is run against a second model that
       stands in for the block (sb_test), once clean and once each with a
       flipped map bit and a strobe one cycle late, and must report an error
       exactly when a fault is injected
   * - unit_stat
     - granted and received words against a model of the map stream and the
       frame ring, aborted maps, reads bounded during traffic and exact after
       it, an update meeting a read and a clear, clear-all under traffic, two
       maps of 512 grants, reset in traffic
   * - unit_plan (windows)
     - ranging and discovery records and window descriptors of either part,
       descriptor record index and count of every burst
   * - unit_range (window phase)
     - ranging and discovery windows against an independent model of the
       window rules, with a fast time base: the list per cutoff, placement in
       one or two parts, EqD at random, at exactly EQD_MAX and one bit beyond,
       silent and double answers with retries and the failure, a discovery log
       overflow, a window cancelled by an aborted map, windows cancelled by a
       slip 1, 2 or 3 cycles after their cutoff (three ranging windows, ranged
       at the next cutoff, and a discovery window, not decided again), a
       suspended ONU ranged again to the same EqD, a drift correction and its
       done notice

Top-level tests of the main path
--------------------------------

These tests run the usual environment, so the scoreboard compares every map
record and strobe with the model, and each adds the checks below. Unless its
row says otherwise, a top-level test of this table and of the tables below
runs in the CI list and in the full build only (``dv/ci.list``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - smoke
     - ID, VERSION, CAPABILITY, STATUS and the reset values of the timeline,
       poll, EqD and profile 0 registers, an unmapped offset that reads 0 and
       ignores writes, SLVERR for a write with a partial WSTRB, TIME_FRAME,
       STATUS.LOCKED after seven frames of strobes in place, and only empty
       maps after reset (both builds)
   * - commit_traffic
     - a commit in mid-traffic that changes profile 0 and the preset EqD of
       one ONU. Shadow writes while it is pending get SLVERR, set SHADOW_WR
       and change nothing. The ONU with the new preset is not granted before
       the map with its EqD update is delivered, and is granted again within
       four maps of it. An ALLOC_RANGE refusal and an ADMISSION refusal (a
       pinned slot and QW_ALLOW) then leave the active tables and the traffic
       as they were, with no MAP_ABORT (both builds)
   * - commit_flag_clear
     - a write that clears SWAPPED, aimed at ten offsets from 12 cycles
       before to 24 cycles after word 0 of the swap frame, once the crossing
       from the AXI port has been measured with TIME_FRAME reads. Allowing
       for the spread of the crossing, a clear that lands before the swap
       must leave SWAPPED set, and one that lands more than 8 cycles after it
       must clear it (long list)
   * - reset_rst
     - ``rst`` alone in mid-traffic. A write taken just before ``rst`` rises
       gets SLVERR, and a read waiting from the fall of ``rst`` is answered
       OKAY, with STATUS.READY set. No ready, map valid or strobe output
       rises more than 24 cycles before the AXI slave accepts again.
       Registers, flags, counters and tables read their reset values, the
       maps are empty, and bursts follow once the population is set up again
       (both builds)
   * - reset_axi
     - ``s_axil_aresetn`` alone for 40 cycles in mid-traffic. A read of ID
       waiting at the release gets its own answer, registers and tables keep
       their values, STATUS shows LOCKED and READY, maps go on, and SLIP,
       MISSING_STROBE, MAP_ABORT and DEADLINE_MISS stay 0
   * - reset_axi_inflight
     - an AXI reset at twelve points of the crossing, each first with a
       write in flight, after which the register reads the old or the new
       value and the same again, and then with a read in flight, after which
       a read of another register gets OKAY and its own value
   * - reset_axi_write
     - writes of TIME_FRAME and then DISC_LOG with ``s_axil_aresetn`` low at
       the first or second ``s_axil_aclk`` edge after the write handshake. At
       the first the reset meets the edge that would raise the request, so
       the write must not be applied. At the second the request has risen,
       and between passes the ``s_axil_aclk`` edges move against ``clk`` in
       steps of 25 ps, so the ``clk`` side takes the payload at every point
       from 3.75 to 5.6 ns after the request, on both sides of the reset
       edge. The test fails if a 125 ps step of that span is left uncovered. After each pass the TIME_WORD and
       TIME_CYCLE snapshot of the last TIME_FRAME read must be unchanged and
       DISC_LOG_LEVEL must not fall, and the eight logged entries are read
       back against the model at the end (both builds)
   * - report_full
     - 1,500 reports back to back from two cycles before the cutoff, while
       the run is busy. TREADY must fall, and only once 512 reports wait.
       Every report must be taken and counted in RPT_ACCEPTED, and RPT_DROP
       stays clear
   * - report_drop
     - reports with each drop cause, in the order the causes are checked and
       with several causes at once (reserved bits, allocation out of range,
       disabled entry, ONU field, ONU not in service, frame tag), each
       counter against its expected count, valid reports of the accepted
       tags, and the RPT_DROP flag set by the drops and not by a valid
       report after its clear
   * - poll_zero
     - seven allocations with a zero estimate, each polled exactly every
       POLL_PERIOD (6) frames with POLL_WORDS (24) over 36 frames, and an
       allocation with 100 words a frame served within 10% of its load
   * - surplus_capped
     - 64 saturated ONUs with equal weights, allocation 10 capped at 500
       words a frame. The capped one gets no more than its cap, and every
       other allocation stays within 2% of the mean of the others, its
       neighbour included
   * - saturate_64
     - 64 saturated ONUs with 1,000 assured words each, four weights and 128
       words of overhead, over frames 136 to 199. Payload at 88% or more,
       no allocation more than one word a frame under its assured rate, and
       each surplus share within 2% of its weight (long list, seed 7)
   * - share_1024
     - 1,024 saturated allocations on 256 ONUs with weights 249 and 250 and
       32 words of overhead, over 64 frames. Payload at 88% or more and every
       allocation within 2% of its weight (long list)
   * - rotation_512
     - 1,024 backlogged allocations with room for 512 grant records. Some map
       carries exactly 512 records, every allocation is granted within 16
       frames and waits at most 4 frames, and DBA_CUT counts (long list)
   * - map_deadline
     - 1,024 allocations on 256 ONUs, all but two saturated. Over 12 frames
       the map for frame N + 2 is complete at the framer by cycle 60,000 of
       frame N, some map carries 512 records, and DEADLINE_MISS stays 0.
       For the other two, a report accepted in the last cycle before the
       cutoff counts in the run, and one accepted in the cutoff cycle waits
       a frame (long list)
   * - map_backpressure
     - the framer stops taking a map after two records and holds TREADY low
       past the deadline and the abort point. The map closes with the abort
       mark, the next map has none, the DEADLINE and ABORT flags are set and
       DEADLINE_MISS and MAP_ABORT count once. Random and long stalls within
       the deadline follow, with no further abort
   * - strobe_cross
     - 32 ONUs on four profiles whose reset and lock open leads exceed guard
       plus preamble, so the first burst of every frame has strobes in the
       frame before. Over 40 frames every strobe kind fires, every strobe is
       on its word, and some reset strobe falls in the frame before
   * - strobe_short
     - the body of strobe_cross with eight ONUs and six frames, the default
       test of ``make gate`` (long list)
   * - strobe_realign
     - slips whose strobe cycle holds a report, a cutoff or both, a realign
       into a frame with CUTOFF 0, and lock regained after the second strobe
       in place. Each report carries a tag that only the intended frame
       accepts, no strobe fires for the frames planned before a slip, and no
       deadline is missed after the last slip (long list, both builds)

Top-level tests of ranging and the arrival monitor
--------------------------------------------------

The ONU population answers every window grant with EqD 0, from its own required
EqD, and the burst-receiver model drives the PHY measurement and energy inputs
from the arrivals it computes. The reference model takes the measurements from
the port, so window records, EqD updates and the monitor counters are predicted
from what the block saw.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - range_drift
     - discovery of 32 ONUs and the discovery log, ranging of all 32 at delays
       spread from 0 to EQD_MAX, then 64 frames of slow drift of eight ONUs in
       both directions with their corrections; prints every strobe error and
       the worst arrival error of each drifting ONU, and fails on any rogue
       word, since no ONU transmits out of turn (long list)
   * - range_short
     - the body of range_drift with 12 ONUs, of which ONUs 3, 7 and 11 drift
       at 4, -5 and 6 bits per frame (11 at EQD_MAX) for 40 frames with a
       fixed grant of 8 words, so that each gives one sample per frame. Each
       drifter must get from 1 to 40/16 + 1 corrections, and every other ONU
       none
   * - range_max
     - two-part windows at EQD_MAX = 1,600,000 bits: EqD exactly EQD_MAX is
       ranged, one bit more fails on both attempts with RANGE_FAIL and
       RANGE_ONU, EqD 0 is ranged (both builds, long list)
   * - range_again
     - an ONU suspended for missing bursts and then an ONU after a reset of the
       ``clk`` domain alone are ranged again while holding their old EqD, and
       get the same EqD (long list)
   * - drift_window
     - an arrival 600 bits late while bursts are planned (suspension, strobes
       of the planned bursts, no overlap), three missing bursts, an unmatched
       delimiter, rogue energy (exactly the 10 injected words in their frame),
       and a new preset that brings the ONU back (full build in the CI list,
       both builds in the long list)
   * - drift_midburst
     - four preset ONUs, ONU 0 at -512 and ONU 2 at +512 bits (the edges of
       the drift window) and ONU 3 at -200. ONU 1 moves from +480 to +600 bits
       between its burst of a frame and its pinned burst at word 50,000, and
       after a new
       preset from -480 to -600 bits inside its pinned burst, 32 words ahead
       of its delimiter. Both moves come while the map of the next frame is
       already delivered. Each burst that arrives outside the window counts
       one suspension with cause 1 (MON_SUSPEND against the bursts in the
       maps, MON_ONU, SUSPEND). The map planned at the next cutoff leaves the
       ONU out, and the one before keeps its burst and strobes. No burst goes
       missing or unmatched, the neighbours are never suspended, ROGUE_FRAME
       and ROGUE_TOTAL hold exactly the late words beyond the margin, and
       received words equal granted words. The min build has no pinned
       bursts, so there the moves fall between frames and inside the only
       burst (both builds, long list)
   * - rogue_early
     - four ONUs on a profile with RESET_LEAD equal to PREAMBLE and a
       DRIFT_WINDOW of 200 bits, ONU 0 arriving 200 bits early and ONU 1
       200 bits late for eight frames: the first lit word of ONU 0 lies 7
       words before R, and no word counts as rogue, none goes missing and no
       ONU is suspended (full build, CI list)
   * - report_return
     - an ONU out of service for exactly 9 and 17 frames (MODE 0 with its
       allocation disabled in the same commit, then MODE 2 with it enabled)
       and for 100 frames (suspended for a missing burst, then MODE 0 and
       MODE 2), every commit accepted,
       each time with a backlog whose grants fill the history before it
       leaves. Between its return and the first run that visits it, one
       report of each of the four accepted tags, and after each the whole
       allocation context read back and compared with the model. The model
       keeps the whole frame of every history entry, and the maps that follow
       are compared record by record (both builds, long list)
   * - range_log
     - a discovery window answered by 40 ONUs fills the log of 32 entries,
       and the 8 answers beyond it count in DISC_OVF and set the DISC_OVF flag
       and ``irq``. Firmware reads all 32 entries (word and bit against the
       model) and the level falls to 0. The flag and the counter stay until
       cleared, and a second window of 12 answers fits in the log (both
       builds, long list)
   * - range_rst
     - ``rst`` alone in a ranging window at three points: after the cutoff
       that decided it but before its grant was delivered, after the ONU's
       delimiter was measured but before the lock close, and after the lock
       close but before the result. After each reset the registers, tables
       and flags read their reset values, ``irq`` is low, no strobe, window
       record or EqD update follows before the next commit, and the
       interrupted ONU is then ranged to the same EqD as a first ranging
       (both builds, long list)
   * - mon_dense
     - 64 ONUs with one word each on profile (2, 6, 2, 8, 2, 10), the shortest
       burst the monitor rule takes, back to back over four frames: every
       delimiter matched, no missing burst, no rogue word, every strobe exact
       and no checker assertion; prints the peak list occupancy. Two tables
       just past the rule (M of 6, and CLOSE_LAG(0) one word short) are
       refused first with the model's reason (both builds, long list)
   * - range_split
     - two ranging windows of two parts whose second part is one word long,
       with CLOSE_LAG(0) at DELIM(0) + 8, answered at EqD 0 and EQD_MAX: both
       ranged, no unmatched delimiter and no rogue word. The same table with
       CLOSE_LAG(0) two words shorter is refused first (both builds, long
       list)
   * - range_frame_end
     - ranging at EQD_MAX 3,200 bits with RESP_TIME 24, so that the grant of
       a two-part window would cross the frame end and the window moves to
       word 99,900. With QW_ALLOW one word short of the moved second part
       the table is refused with reason 11, and with exactly that part two
       ONUs (EqD 0 and EQD_MAX) are ranged with their grants at word 0 of the
       next frame. A discovery window of the same shape follows, also with
       its grant at word 0. Every record and strobe is compared with the
       model, and the EqD, context and monitor counters after ranging (both
       builds, long list)
   * - range_slip
     - four ONUs, each put in MODE 1 by a commit of its own with RANGE_RETRY
       1, so that the cutoff of the swap frame F decides its ranging window
       for frame F + 2. A frame strobe 3, 0, 1 or 2 cycles after that cutoff
       realigns. The offset is measured at the ports, from the frame strobes
       and in the full build also from the fall of ``s_ntc_tready`` in the
       cutoff cycle, and must be the one intended. The slip cancels the
       window, so frame F + 2 may get no map or only a header and an aborted
       trailer, the next cutoff decides a new window whose grant is the only
       window record of maps F + 2 to F + 6 and lies in map F + 3, the EqD
       update goes out in map F + 6, and early in frame F + 5 the ONU's
       context must read in service with its required EqD, because map F + 6
       is due by the DEADLINE of frame F + 4. RANGE_FAIL and its flag must
       not change, RANGED and SLIP must be set, and every record and strobe
       is compared with the model. Four more ONUs repeat this at RANGE_RETRY
       2. Each leaves its first window in map F + 2 unanswered, which the
       model must count as one failed attempt with the ONU still unranged and
       RANGE_FAIL unchanged, and the slip then meets the cutoff of frame F + 3
       that decides the retry window, with the same checks from there on
       (both builds, long list)
   * - range_slip_realign
     - four passes at CUTOFF 1 (a first window with an earlier one
       outstanding, a retry at RANGE_RETRY 2, a discovery window, a first
       window with EqD 0). A strobe out of place realigns, so the new
       frame's cutoff falls in the cycle of its own slip. The strobe cycle
       and, in the full build, the 32 low cycles of ``s_ntc_tready`` are
       measured at the ports. The window decided at that cutoff must be the
       only window record of maps g + 2 to g + 6, in map g + 2, with the EqD
       update in map g + 6 and the context in service. RANGE_FAIL is
       unchanged, and DISC_LOG and every record and strobe match the model
       (both builds, long list)
   * - range_slip_twice
     - the same with a second strobe one cycle after the first, so that two
       cutoffs come in consecutive cycles. The first realigned cutoff's
       window is cancelled and the second's is left in place, with 33 low
       cycles of ``s_ntc_tready`` (both builds, long list)

Directed cases of the second review
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - S1, overhead of the waiting ONUs above the capacity left
     - unit_dba (ovh_exceed: 100 assured ONUs and 156 surplus-only ONUs)
   * - S2, zero open weight
     - unit_dba (zero_div, the all-limited case)
   * - S3, ranging an ONU that holds an old EqD
     - range_again
   * - S4, a later commit must not restore a preset EqD
     - unit_range (unchanged preset ONU across a second swap)
   * - S3 at unit level
     - unit_range (window phase: ONU 5 suspended, ranged again, same EqD)
   * - S5, maps too late for the ONUs
     - unit_map (abort at the lead it is given before the frame) and unit_csr
       (TIMELINE refusals of an abort lead too low and too high, and the
       abort lead of T_EQ + TX_LATENCY at its bound)

Proofs
------

``make formal`` runs ``scripts/formal.sh``, which starts every task of every
``.sby`` file under ``dv/formal`` (the ``eqy`` folder aside) with
``FORMAL_JOBS`` proofs at a time and prints ``PASS`` or ``FAIL`` for each. A
proof passes only when sby ends with PASS, so a failed, undecided, timed-out
(``FORMAL_TIMEOUT``, 30 minutes) or broken proof fails the target. Every proof
except the cover task ``ram_cover`` (a bounded search of 24 steps) is unbounded
(abc pdr, or k-induction where the harness states the invariants) at a small
size. The harness in each folder drives the block with free inputs after a
first reset and writes its properties as immediate assertions, and the bound
checker of the block holds the same rule as concurrent SVA for the simulations.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Properties
   * - fifo (flop, flop_odd, ram)
     - 4 x 4, 3 x 4, 8 x 513
     - count, ``in_ready`` and ``out_valid`` of a plain FIFO, and one marked
       word, pushed at any time, leaves exactly when the words ahead of it
       have left (no word lost, duplicated or reordered)
   * - fifo (ram_deep, ram_cover)
     - 32 x 17
     - the same for the RAM form at the size of its unit test, with the
       whole marked word compared on the way out, and a cover of a word
       that passes through the RAM
   * - mon_queue
     - 8 x 4
     - the same for two pushes a cycle, a pair taken whole while two words
       fit and the first push ahead of the second
   * - hs
     - 2 stages
     - every take belongs to a started request that is not done and has not
       been taken since the last destination reset, every done follows a take
       of its own request, and a start finds both sides idle, with resets of
       either side at any time
   * - rmw
     - 4 x 4
     - the modify step sees the last write to its entry at every distance,
       the result of the op ahead of it included, over a RAM model whose read
       of a word written on the same edge returns any data
   * - brx_queue
     - 4 entries
     - reads in flight equal grants less pushes and skips, no push into a
       full FIFO, reads within a frame go up by one from index 0, the slot
       valid bits are the slots from the read pointer on, and entries leave
       the queue from its front in push order, through the head or, at the
       realign of a first alignment, several at once from the FIFO. The
       entries that leave there are assumed to be a front run, as the time
       order of the strobes makes them
   * - csr_event
     - as built
     - a flag write clears only the flags of its ones and an event of the
       same cycle keeps its flag, and a counter write leaves the increment of
       that cycle while a count stops at all ones (read back through
       ``rd_value``, for the counters at 0x040, 0x07C and 0x0C4)

Data order is proved with a marked word. Bit 0 of every word pushed is low
except in one push, chosen freely, and the harness counts the words ahead of
it. Every bit lane of the data path is built alike, so the other bits need no
tracking. The FIFO takes its RAM form at 8 words once it holds more than
4,096 bits, so the RAM form is proved at 8 x 513, where only bit 0 reaches the
property, and again at 32 x 17 with every bit of the marked word compared. The
register-file model returns free data in a cycle after one without a read,
because the liberty does not promise that the output holds. Its harness states where each word of the FIFO order sits (a slot, a read in
flight or a RAM address), which makes the property inductive in one step.

The two clocks of the handshake run off the global step of sby
(``multiclock on``). The destination clock rises two or three times in every
source period, as 533.33 MHz against 200 MHz does, at any phase. Resets of
either side come at any source or destination edge.

Mutants
-------

``dv/mutants.tsv`` lists deliberate test bugs: one-line faults drawn with
``scripts/mutant_draw.sh`` (lines drawn with ``shuf`` from each unit, the fault
taken from a fixed operator list, half of them in control logic). Each is
applied to a copy of the tree by ``scripts/mutant_run.sh`` and run against the
unit test named in its row. A unit's rows are drawn once its own test passes,
and the table is committed before any run. A fault that does not build, or
whose line is gone, leaves the table. A line that moved or was rewritten is
not gone while the same logic is in the design, and the row then keeps its id
and fault on the line that now does the job. The line number of a row can lag
behind the RTL, and ``scripts/mutant_apply.py`` then finds the line by its
text, which must occur once in the file. A survivor gets a new test, a proof of equivalence or a written
waiver in ``dv/mutants_waived.list``, which allows at most two. The table
holds 52 rows.
In ``make mutants JOBS=8`` of this revision, in ``bash .ci/run``, 43 rows
were killed and the other nine proved equivalent.
``dv/mutants_equivalent.list`` names nine rows with their proofs (M11, M12,
M21, M42, M70, M71, M73, M74 and M78), and ``dv/mutants_waived.list`` and
``dv/mutants_open.list`` hold no row.

A mutant is killed when its unit test fails in simulation, by a check, an
assertion or the cycle watchdog. A build error or a wall-clock time-out is no
kill. Each mutant builds only the sources its unit test names in
``dv/unit/units.list``, on one core, and the objects that the fault leaves
unchanged come from ccache when it is installed (``.ci/run`` installs it).

A survivor that is equivalent to the design is proved so, and the proof named
in ``dv/mutants_equivalent.list`` runs again in every mutant run. A proof
counts only when eqy or sby ends with PASS, so a failed, undecided, timed-out
or broken proof fails its row. Mutants that change the reset value of a
register (M12) are proved by ``dv/formal/eqy/reset_value.sh``. Both
copies start in the state that one reset cycle leaves, the register and the
state machine that decides when it is read are left unmatched, and the abc pdr
engine finds the invariant that the copies agree wherever the register is
read. Submodules are black boxes, so their inputs are compared and their
outputs are taken as equal. The bits of each signal are joined into one
partition. eqy cuts the design at every matched net. In pk_plan (M12) the
matched nets ``idle`` and ``obs_pop`` decode the state register exactly as the
case statement does, and the optimization in ``prep`` merges them with the
case statement's own decodes, so the state machine would take its own state
as a free input. That proof therefore elaborates with ``proc`` and
``opt_clean`` alone. The M12 setup was also run against M09 and against copies
in which the reset value of ``rec_valid_reg`` is 1 or ``run_start`` no longer
clears ``grp_active_reg``, and it failed on each. eqy only warns when a name
given as unmatched is not found, and then proves the rest, so the script fails
the proof on that warning. The names are looked up in the top module alone,
because eqy would also warn for every black box that lacks them. A survivor
without a finished proof stays in ``dv/mutants_open.list`` with its reason and
is also listed in ``doc/known_issues.rst``. The list is empty.

The two reset mutants of pk_notice (M42, M71) are proved the same way. The
cell written with the mutated register reaches the RAM only after the sweep,
and the sweep register is also the port ``notice_init_done``. The proof gives
that port a buffer of its own, kept through ``opt_clean``, so the sweep
register can stay unmatched with the marks, valids and forwarding registers
that the reset value reaches, and the partition of the RAM write data no
longer takes the sweep state as a free input. Each proof was also run against
a fault it must find (M54 through the M42 setup, and M42 with the sweep mask
removed from the RAM write data) and failed there.

M11 resets ``used_reg`` of pk_plan_obs to ones. The register is read only
outside S_IDLE, and the state machine leaves S_IDLE only on ``start``, which
loads it in both copies. Through ``reset_value.sh`` nearly all of its proof
time went into one abc pdr partition that had to find that invariant, so M11
is proved by a miter in ``dv/formal/miter/M11`` instead. The script applies
the row to a copy with ``dv/formal/eqy/apply_mutant.sh``, renames the mutated
module, and runs sby on a harness that drives both copies with the same free
inputs. The harness asserts in every cycle that:

- every output of the two copies is equal,
- every other register is equal, the quiet window words included,
- ``used_reg`` differs only in S_IDLE.

Both copies power up alike, and reset can come in any cycle. The invariant
holds in one step, so k-induction (smtbmc with boolector, depth 2) proves it,
once with PIN_WAIT at 0 and once at 1. A register missing from the harness
starts free in each copy, which can only make the proof fail. Boolector is
used because yices was slower on the PIN_WAIT = 1 task and abc pdr did not
finish it within 2 minutes.

The proof script was also run with each of these faults as the M11 row of a
scratch copy of the table, and failed on every one:

- ``used_reg`` loaded with ones on ``start`` (line 157),
- ``free_words_reg`` computed as the frame size plus ``used_reg``,
- ``state_reg`` reset to S_QW,
- a kept burst adding its payload words to ``used_reg`` rather than its length,
- the grace count of the first pin beat taken only when PIN_WAIT is set.

It also failed, rather than passed, without the ``used_reg`` assertion (the
induction step fails and sby ends UNKNOWN), with a solver that exits at once
(ERROR), on a time-out, and with a register of the module renamed.

The runner starts the proofs together with the simulations, two at a time and
longest first, prints the time of each mutant and proof, and fails the run
when a mutant is both killed and proved equivalent. Each mutant test runs
under an 8 GB address-space cap, and a simulator ended by a signal counts as a
crash and no kill, because a mutated loop that never ends otherwise grows
without bound.

M70 carries the fault of M08, a row that left the table, on the line that
builds the walk entry of the op FIFO in pk_range, and sets the EqD field of
that entry to ones. The entry is always a SET_STATE op, and ``ctx_op_arg``
carries the EqD field only of WRITE and SET_EQD ops. No other logic reads the
words of the FIFO, so no port shows the change.
``dv/formal/eqy/M70/run.sh`` proves it equivalent at full size (256 ONUs). The
op FIFO (16 words in flops) is flattened into the module, and its words, the
entry and the read word are left unmatched, so every partition that reads the
FIFO holds the words of both copies. As in the pk_notice proofs, the port
``ctx_op_code`` gets buffers of its own, so the argument decode reads the code
field of the word rather than a free input. abc pdr then finds the invariant
that the copies agree in every word except in the EqD field of a SET_STATE op.
No reset state is loaded, because the FIFO words have no reset and an unwritten
word is undefined in the gold copy.

The sat strategy runs first with a 5 s limit per solver call. The partitions
that read the FIFO, and those of the 256-bit state vectors, pass on to abc pdr,
because the SAT solver spent minutes on the index decode of those vectors,
while abc pdr proves each of them in a few seconds. The script was also run on
a copy of the tree with the EqD field of the ``res_ok`` WRITE entry forced to
ones instead, and failed there on ``ctx_op_arg``.

The commit check has five rows. M21 was drawn with the register file. M74 to
M77 were drawn from the check's own files with
``scripts/mutant_draw.sh csr_check 4 2412`` and run against unit_csr. M77 let
the loop that drives ``pin_order`` run once past the last slot. The lint of
pk_csr in unit_csr fails on that out-of-range selection (SELRANGE), so the row
left the table as one that does not build, and M78 took its place, drawn with
``scripts/mutant_draw.sh csr_check 1 77``. M75 (M computed as the smallest
DELIM less the smallest GUARD + PREAMBLE) and M76 (the overlap test of pinned
bursts taking either condition rather than both) change the PROFILE spread and
PIN_OVERLAP refusals that unit_csr checks. M21 and M74 let a tie in the
minimum or maximum search of the profile rule take the later profile, whose
value is the same. M78 lets that search read a fifth profile, past the last one. The read
has no defined value, and Yosys gives it no effect on the minimum or maximum.
These three are proved by ``dv/formal/eqy/combinational.sh``, which compares
the module as it stands with every register matched by name. The same script
fails on M75 and M76.

M01 to M04 and M40 keep the ids, classes and faults of their first draw from
pk_ctx and pk_notice, on the lines that do the same job in the release RTL:

- M01 to M03 are in pk_rmw, the read-modify-write pipeline that pk_ctx
  instantiates for the allocation and the ONU context. M01 resets the stage 1
  valid to 1. M02 and M03 invert the address compare that forwards the last and
  the second last RAM write into stage 2.
- M04 inverts the NONE test of the ONU context's write decode. That test sets
  ``op_write`` of the ONU pipeline in pk_ctx (``ocx_take_write``), so the
  fault blocks the RAM write of every ONU op.
- M40 drops the negation of the cutoff term ``tb_cutoff_soon`` of
  ``s_ntc_tready``.

pk_stat also instantiates pk_rmw, but M01 to M03 run against unit_ctx only, so
they say nothing about unit_stat.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
   * - M01
     - ``rtl/common/pk_rmw.v`` 89
     - unit_ctx
   * - M02
     - ``rtl/common/pk_rmw.v`` 118
     - unit_ctx
   * - M03
     - ``rtl/common/pk_rmw.v`` 119
     - unit_ctx
   * - M04
     - ``rtl/units/pk_ctx.v`` 232
     - unit_ctx
   * - M40
     - ``rtl/units/pk_notice.v`` 93
     - unit_notice

M15 turned the increment of a loop in pk_map into a decrement. That loop never
ends, so synthesis cannot elaborate the module, and the row left the table as
one that does not build. M73 took its place, drawn from pk_map with
``scripts/mutant_draw.sh map 1 15``. It lets the reset loop of the slot
registers run a fifth time, which only writes reset values to an index past
the four slots. It is proved equivalent through
``dv/formal/eqy/reset_value.sh`` with every net matched, because both copies
elaborate alike.

M19 (a pop that sets ``head_valid_reg`` instead of clearing it) is on line 407
of pk_brx_queue, in the branch of the queue that a realign does not take.
M20 (the frame tag of the reader stepping back) is on line 107.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

The rows below left the table. No fault text of a kept row has been rewritten
beyond its indent. M21, M22 and M24 moved with their text to the files that
the register file was split into, and M19 took the indent of its branch.

.. list-table::
   :header-rows: 1

   * - Row
     - Why it left
     - Where its fault is now
   * - M01 to M04
     - the context pipelines of pk_ctx moved into pk_rmw, and M31 to M34 were
       drawn in their place
     - back under their own ids (above)
   * - M08
     - its line in pk_range became the ``op_in`` assignment of the walk entry,
       and M70 was drawn in its place
     - M70 is the same fault on the same logic, proved equivalent
   * - M14
     - the pk_map rings were rebuilt on one RAM per slot, and M79 and M80
       were drawn from pk_map in its place and in that of M13
     - M14's compare is now ``rec_last`` and has no row. M13's line, the
       reset of ``done_aborted_reg``, is still in pk_map, so M13 is back in
       the table
   * - M15
     - it does not build (above)
     - replaced by M73
   * - M16
     - pk_map frees its ring slots from the frame number in every cycle, so
       the frame cycle 0 register ``fcyc_zero_reg`` is gone, and M90 was
       drawn from pk_map in its place
     - no line does its job
   * - M17
     - pk_tbase no longer forms an L1 word for the realign cycle, because
       ``tb_l1_valid`` is low in that cycle, so no line does its job
     - replaced by M72
   * - M40
     - ``s_ntc_tready`` was rewritten around ``tb_cutoff_soon``, and M71 was
       drawn in its place
     - back under its own id (above)
   * - M43
     - ``ev_ntc_miss`` was renamed ``ev_miss_reg``
     - M54 is the same fault on the renamed register
   * - M77
     - it does not build (the commit check rows above)
     - replaced by M78
   * - M79 of pk_brx_queue
     - a reset of ``fifo_rd_ptr_reg`` to ones, drawn in place of M19 while
       M19's line had only moved
     - M19 is back on its line. The id M79 now names a pk_map row

``make mutants`` runs every row of the table and the proofs of
``dv/mutants_equivalent.list``, and ends with the counts of killed, proved,
waived and open rows. It fails when a row is neither killed nor proved nor
listed as waived or open, when a row is gone or does not build, when a killed
row's proof passes, and when more than two rows are waived.

Coverage
--------

``make coverage`` builds every unit testbench and both top-level builds with
Verilator line and branch coverage and the cover properties of the checkers
(``--coverage-line --coverage-user``), runs the CI list of both builds and
merges the data files with ``verilator_coverage``. The merged data is written
as an lcov trace file (``--write-info``), and the cover properties go to a
second trace file of their own (``--filter-type user``).

``lcov --extract`` keeps the RTL files of the trace and leaves out the macro
models in ``rtl/common/macros``, so testbench files and checkers are not
counted. ``scripts/coverage_report.py filter`` then merges the copies of each
point and removes the excluded lines, and ``lcov --add-tracefile`` writes what
is left as ``build/cov/rtl.info``. Every figure of the report comes from lcov
on that file. ``lcov --list`` prints the lines and branches of each file, and
``lcov --summary`` prints the total and checks it with ``--fail-under-lines``
and ``--fail-under-branches``. ``scripts/coverage_report.py check`` compares
the counts that lcov wrote for each file in ``rtl.info`` with the target,
looks for the data file of every test and counts the cover points.
``verilator_coverage`` also writes annotated sources, with every point and its
count, to ``build/cov/annotated``.

The counts are those of ``verilator_coverage --write-info``. A point is merged
over every instance and parameter set of its module, so a file's figure is
that of the module wherever it runs. Every build adds its own copy of a point,
and the filter merges the copies that share a line, block and kind and keeps
the highest count. A line is hit when a hit point starts on it or spans it.
Every point of a line that holds more than one point is a branch, so both arms
of an ``if`` and of a ``?:`` count. Note that the ``else`` arm of an ``if``
starts on the line of the ``if``, so the line of an ``if`` whose own arm never
runs still counts as hit when the ``else`` arm runs, and only its branch shows
the miss. A line that two builds run holds two copies of its point, so it
carries a branch that the same line run by one build would not have. The trace
gives no column, so two points of one kind on one line (two ``case`` items or
two nested ``?:``) are merged into one branch, and a miss of one is hidden while
the other is hit.

The switch is ``COVERAGE=1`` in the environment of ``scripts/test.sh``,
``scripts/unit.sh`` and ``dv/tb/run_top.sh``. It adds the two options to every
simulator build, so instrumented binaries never mix with plain ones, and each
simulation writes its own data file into a ``coverage`` folder of its build
directory. ``make coverage`` deletes the data files of the last run before it
starts. ``make coverage-report`` prints the report of the last run again.

The target is 90 % of lines and of branches, in every file and in total. Code
that no test can reach, such as the constant functions that size the RAM
tiles, is left out by a line of ``dv/coverage_exclusions.txt`` with its
reason. So are the tile wrappers, which hold only a generate choice of macro
instances and give Verilator nothing to count. A figure under the target
stays in ``dv/known_failures.list`` as a line ``coverage <file> lines <percent>
branches <percent>`` followed by the reason, and it passes only while both
figures are at least the listed ones. The total is checked by lcov alone and
cannot be listed. A cover point that is not hit is listed as ``coverage <cover
point> missed`` and its reason. The report prints UNMET or MISSED beside every
such figure, listed or not.

A test of ``dv/known_failures.list`` that fails ends in ``$fatal`` before
Verilator writes its data file, so its missing file is printed with the test's
name and does not fail the report. ``rtl/pk_top.v`` and
``rtl/units/pk_notice_off.v`` are excluded whole, because they hold only
instances, generate choices and continuous assignments, which Verilator does
not count.

The report prints a FAIL line and exits non-zero when any other test of the
list leaves no data file, when an RTL file has no data, when a file it reads is
missing, when lcov cannot read a trace file, on a line of the exclusion or
known-failure files that it cannot parse (an exclusion without a reason is
one), on a cover point without a label, on an exclusion that matches no point,
on a figure under the target or a missed cover point that is not listed, and
when the cover points in the data and in the table below differ.

Cover points
------------

Each cover point is a labelled ``cover property`` in the checker named, bound
into every instance, and its label stands on the line of the ``cover`` statement
or the line before. The report takes its count from the merged data of every
test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Hit when
   * - ``c_fifo_full``
     - pk_fifo_chk
     - a push is offered to a full FIFO (any instance)
   * - ``c_rpt_kept``
     - pk_rpt_chk
     - a report after a swap counts a run from before it for an allocation the swap kept in place
   * - ``c_rpt_stall``
     - pk_rpt_chk
     - a report waits on ``s_rpt_tready`` after initialization
   * - ``c_rpt_cutoff_drop``
     - pk_rpt_chk
     - a cutoff replaces a kept one, which is dropped
   * - ``c_rpt_drop_range``
     - pk_rpt_chk
     - a report is dropped for an allocation out of range
   * - ``c_rpt_drop_disabled``
     - pk_rpt_chk
     - a report is dropped for a disabled allocation
   * - ``c_rpt_drop_onu``
     - pk_rpt_chk
     - a report is dropped for an ONU out of service
   * - ``c_rpt_drop_inactive``
     - pk_rpt_chk
     - a report is dropped for an inactive allocation
   * - ``c_rpt_drop_rsvd``
     - pk_rpt_chk
     - a report is dropped for a reserved bit
   * - ``c_rpt_drop_tag``
     - pk_rpt_chk
     - a report is dropped for a wrong tag
   * - ``c_ctx_dbg_in_run``
     - pk_ctx_chk
     - a debug read is answered while a DBA run is active
   * - ``c_ctx_rpt_held``
     - pk_ctx_chk
     - a report op waits for the context port
   * - ``c_dba_cut``
     - pk_dba_chk
     - the DBA reports a cut run (``ev_cut``)
   * - ``c_dba_stale``
     - pk_dba_chk
     - a stale estimate is set to 0 (``ev_stale``)
   * - ``c_dba_gap``
     - pk_dba_chk
     - the DBA leaves a gap between passes on the context port
   * - ``c_dba_cap_in_run``
     - pk_dba_chk
     - the capacity is loaded while a run is busy
   * - ``c_dba_rec_limit``
     - pk_dba_chk
     - a run uses all 512 records
   * - ``c_plan_window``
     - pk_plan_chk
     - a ranging or discovery record is placed
   * - ``c_plan_eqd_full``
     - pk_plan_chk
     - a map carries the largest number of EqD updates
   * - ``c_map_stall``
     - pk_map_chk
     - the framer holds ``m_map_tready`` low on a valid beat
   * - ``c_map_abort``
     - pk_map_chk
     - an aborted map ends with its trailer (bit 59 set)
   * - ``c_tb_slip``
     - pk_tbase_chk
     - a strobe away from the flywheel slips the time base
   * - ``c_tb_missing``
     - pk_tbase_chk
     - a frame strobe is missing
   * - ``c_tb_realign_lane1``
     - pk_tbase_chk
     - the time base realigns on a strobe in lane 1
   * - ``c_brx_late``
     - pk_brx_queue_chk
     - a burst read arrives after its first strobe word
   * - ``c_brx_realign_passed``
     - pk_brx_queue_chk
     - two or more entries of one queue that the new time has passed leave
       at the realign of a first alignment
   * - ``c_range_ok``
     - pk_range_chk
     - a ranging window gives an EqD
   * - ``c_range_fail``
     - pk_range_chk
     - a ranging attempt fails
   * - ``c_range_qw_tail``
     - pk_range_chk
     - the second part of a two-part window is placed
   * - ``c_mon_miss_limit``
     - pk_mon_chk
     - an ONU reaches the missing-burst limit
   * - ``c_mon_window_suspend``
     - pk_mon_chk
     - an arrival outside the drift window suspends an ONU
   * - ``c_mon_eqd_update``
     - pk_mon_chk
     - a drift correction is handed to the plan
   * - ``c_mon_rogue``
     - pk_mon_chk
     - rogue energy is counted
   * - ``c_ntc_forward``
     - pk_notice_chk
     - a notice meets the one before it on the same cell
   * - ``c_ntc_held``
     - pk_notice_chk
     - a notice waits on ``s_ntc_tready`` after initialization
   * - ``c_ntc_miss_late``
     - pk_notice_chk
     - a notice misses as late
   * - ``c_ntc_miss_horizon``
     - pk_notice_chk
     - a notice misses beyond the horizon
   * - ``c_ntc_miss_no_slot``
     - pk_notice_chk
     - a notice misses without a pinned slot
   * - ``c_ntc_miss_reassigned``
     - pk_notice_chk
     - stored demand meets a slot with another owner
   * - ``c_ntc_miss_disabled``
     - pk_notice_chk
     - stored demand is read out for an ONU out of service
   * - ``c_ntc_miss_expired``
     - pk_notice_chk
     - stored demand of an older frame is found in its cell
   * - ``c_ntc_miss_truncated``
     - pk_notice_chk
     - a pinned grant is cut to the slot's SIZE
   * - ``c_ntc_list_drop``
     - pk_notice_chk
     - the pinned list of a dropped cutoff is cleared and its grants expire
   * - ``c_ntc_drop_behind``
     - pk_notice_chk
     - a list is dropped while the other bank still holds a list
   * - ``c_ntc_cut_short``
     - pk_notice_chk
     - a cutoff ends a read-out early, and the new list starts in the cycle
       of the old list's last beat
   * - ``c_stat_sweep``
     - pk_stat_chk
     - a clear-all sweep runs after initialization
   * - ``c_csr_swap``
     - pk_csr_chk
     - a commit swaps the tables
   * - ``c_csr_slverr``
     - pk_csr_chk
     - an AXI access gets SLVERR
   * - ``c_check_done``
     - pk_csr_check_chk
     - the commit check finishes
   * - ``c_irq``
     - pk_csr_event_chk
     - an enabled flag raises ``irq``

Register and statistics tests
-----------------------------

These tests read the register map as the specification lists it, so a register
added to the design but not to the specification shows up as a mismatch. They
drive the PHY measurement, energy and notice inputs themselves by forcing the
ports, so they do not depend on the burst-receiver and notice models. The
register header ``sw/pk_regs.h`` is read by ``regs_reset`` at run time and its
offsets, counter offsets, flag bits and refusal codes are compared with the
tables of the specification. Its field masks and single-bit defines are
compared with a table in the testbench taken from the specification, a define
missing from either side fails, and every SHIFT define must be the lowest bit
of its MASK.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - regs_reset
     - every offset of the register map after reset, every unmapped offset
       reading 0 and a sample ignoring writes, the writable bits of every
       register, the register header, and the clearing write of every flag
       and counter that the testbench can provoke: LOCK, RPT_DROP, UNMATCHED,
       ROGUE, REFUSED, SHADOW_WR, SWAPPED, DEADLINE, ABORT and MISSING (both
       builds, in the CI list and the long list)
   * - stat_counts
     - granted words against the grant records of delivered maps and received
       words against the measured bursts, with one ONU silent and a clear of
       one allocation in mid-traffic. Two clear-all sweeps follow, each
       started while the framer holds a map that it then takes during the
       sweep. A STAT_LO read goes into the first sweep and a clear of one
       allocation into the second. Each must be sent early enough to meet the
       sweep and be answered after its end within 1,100 cycles, and the read
       must return 0. Without the statistics every read must return 0 (full
       build, in the CI list and the long list, and it passes in the min
       build)
   * - stat_saturate
     - granted and received counters of four allocations preloaded to
       2^48 - 1 - 10,000 through the testbench's access to the RAM cells:
       below saturation before traffic, then saturated and holding there for
       four more frames, every read a saturating sum of the events that the
       model allows, and a clear of one allocation counting again from 0
       while the others stay saturated (long list)
   * - min_options
     - in the min build, notices taken and dropped, a statistics window of
       zeros, no rogue count and CAPABILITY bits 2:0 at 0, and in the full
       build the same stimulus with every unit present (both builds, in the
       CI list and the long list)

Commit, swap and realign tests
------------------------------

These tests drive the commit check at its bounds, swap tables under backlog
and realign the time base, and compare the runs, maps and estimates around
each swap or realign with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - admission_pinned
     - a table whose admission sum is exactly 100,000 words, with three
       pinned slots filled by notices in every map, QW_ALLOW equal to a
       discovery window requested every frame, four polls of idle ONUs on the
       largest overhead and 40 saturated ONUs sharing the rest as rates. The
       table is swapped in and one more word of assured rate is refused with
       reason 8, both as in the model. Over 30 maps every saturated
       allocation gets its rate floor less at most one word in every map and
       its rate within one word a frame, and every map carries its pinned
       grants at their slots (both builds, long list)
   * - cutoff_swap
     - CUTOFF 58,001 and DEADLINE 64,001 refused with reason 7 as in the
       model, then both bounds swapped in under 1,016 saturated allocations
       and a second commit that changes the tables with them in force. Every
       map around both swaps is complete by its deadline, a fixed grant and a
       moved pinned burst follow the tables of each run, the notice read-out
       starts at the CUTOFF in force, and DEADLINE_MISS, MAP_ABORT and
       NOTICE_MISS stay 0 (both builds, long list)
   * - commit_records
     - a table with a record count of 513 refused with reason 9, the active
       bank and the maps unchanged, then the table at 512 swapped in (long
       list)
   * - commit_range_fit
     - ONUs in MODE 1 with QW_ALLOW 0, with a two-part window whose grant
       would cross the frame end, and with a window over twice QW_ALLOW, each
       refused with reason 11 and the index the model gives, then a window of
       one part swapped in with the ranging windows in the maps (both
       builds)
   * - commit_index
     - REFUSE.INDEX against the model for ALLOC_RANGE with two overlapping
       pairs, with nested blocks at one FIRST and with a block past the end,
       and for PIN_OVERLAP with two bursts inside a long one and two at one
       OFFSET (both builds)
   * - commit_window_read
     - SLA and ONU shadow entries with distinct contents in every word are
       read through the table window back to back from the COMMIT write
       through a passing check, and again just after COMMIT falls after
       copy-back. A read is then aimed across the end of a refused check in
       13 passes on the SLA table and 13 on the ONU table, from 51 cycles
       before the end to 45 after it, 8 cycles later on each pass. Every read must return the entry as written. Shadow writes
       during a check must answer SLVERR, set SHADOW_WR and leave the entry
       and TBL_CMD unchanged (both builds)
   * - commit_profile_index
     - REFUSE.REASON and REFUSE.INDEX against the model for PROFILE with a
       lead spread fault on profile 1 and an overhead of 3 on profile 2, the
       same faults swapped, RESET_LEAD, OPEN_LEAD and CLOSE_LAG each with
       two profiles above another by more than M - 1, an OPEN_LEAD fault on
       profile 1 beside a RESET_LEAD fault on profile 3, and two profiles with
       the same largest RESET_LEAD. ALLOC_ONU and PIN_FRAME each get their
       two faults on a lower and a higher entry, in both orders. The mended
       tables are then swapped in
   * - commit_cutoff
     - commits of CUTOFF from 50,000 to 0, from 0 to 1 and from 1 to 50,000,
       each with a new slot at the head of the pinned order, while notices
       come at full load and reports flow; every record of every map against
       the model, the notice counters, no abort and no deadline miss (both
       builds, long list)
   * - swap_deadline
     - with 1,024 saturated allocations on 256 ONUs and 512 grant records a
       map, CUTOFF 0 with DEADLINE 8,047 refused with reason 7 as in the
       model, then DEADLINE 8,048 swapped in and a second swap with CUTOFF
       already 0. Every map from the first swap frame on must be complete by
       its deadline, the maps of both swap frames with 512 records, and
       DEADLINE_MISS and MAP_ABORT stay 0 (both builds, long list)
   * - swap_move
     - one commit under backlog moves allocation 3 from ONU 0 to ONU 1 and
       allocation 28 from ONU 5 to ONU 4, and moves ONU 3 from allocations
       16..19 to 18..22, while ONU 2 keeps its block. In the frame before the
       swap and in each of the five frames from it, a report of one of the
       four accepted tags for every enabled allocation, each followed by a
       read of its estimate against the model, and every estimate read again
       later in the frame (both builds in the long list, full build in the
       CI list)
   * - swap_keep
     - one commit under backlog moves allocation 3 from ONU 0 to ONU 1 and
       ONU 3 from allocations 12..15 to 13..15 with 12 disabled, gives
       allocation 9 a new ASSURED and MAXR, and leaves the blocks of ONUs 2, 4
       and 5 alone. Allocations 0 to 19 get a fixed load of 150 + 25a words a
       frame with polling off, and ONU 5's four are saturated. Two reports
       before the first grant make every allocation granted, and so reporting,
       in every frame. Every map against the model, and every enabled estimate
       read back against the model twice a frame (after the frame's reports
       and after its run) from the commit to the fifth frame after the swap.
       For the eight allocations of ONUs 2 and 4, whose history the swap
       keeps, each of the three maps before the swap frame and the two from it
       must hold a grant, and the words granted up to each map t, from the
       first load to the ninth frame after the swap, must not exceed the words
       queued by frame t - 2, the newest report that the run planning t can
       have seen. The largest excess is printed with its map (both builds in
       the long list, full build in the CI list)
   * - swap_update_order
     - eighty ONUs without allocations in preset mode. A swap replaces the
       queued updates of ONUs 64, 70 and 72 while ONU 64's is at the head of
       the update queue. Later swaps, each with 64 new updates queued behind,
       replace the update at one place from 1 to 6, then at places 0 to 6 and
       40 together, then at places 1, 3 and 40 while the head keeps its
       PRESET under a new PROFILE. The EqD records of every map until the
       queue is empty are compared with the model and with the queue that the
       replace-in-place rule gives, so every replaced update must go out in
       its own place with its new value. A further pass moves the ONUs queued
       at places 1, 5 and 30 to MODE 0, 1 and 0 at one swap while the ONU at
       place 12 gets a new PRESET. Every later map must drop the withdrawn
       updates, keep the others in their places and send the MODE 1 ONU's
       ranging result, with its required EqD, ahead of them (both builds,
       long list)
   * - swap_realign_eqd
     - ONUs 0 to 64 in preset mode at CUTOFF 1, and ONU 5 arriving 100 bits
       late from frame 15 on. A second commit gives ONU 64 a new PRESET and
       swaps at frame 16 while ONU 64's first update is still queued, with the
       drift correction of ONU 5 queued behind it. A slip then enters frame 17
       after 60, 100, 150 or 200 cycles of the swap frame, one pass each. The
       map of frame 19 must carry the EqD records of ONU 64 (27,064) and ONU
       5 (19,905) in that order and no burst of ONU 64. Maps 20 to 22 must
       send neither record again and hold one burst of each ONU, both contexts
       must read in service with the new EqDs, and SLIP counts 1 with no abort
       or deadline miss (both builds in the long list, full build in the CI
       list)
   * - swap_realign_load
     - Thirteen commits, each moving a pinned slot to the head of the OFFSET
       order, with notices at full load and reports flowing. Slips come 1,
       2, 100, 1,000 and 2,040 cycles into swap frames at CUTOFF 0 and 1 and
       1,000 cycles in at CUTOFF 1,500. One swap frame is entered by a
       realign 300 cycles early, and one hold holds two slips, so the frame
       between them takes no cutoff. Per swap, ``s_ntc_tready`` must fall
       exactly once, where the swap hold or the frame's own CUTOFF puts the
       cutoff, and rise 32 cycles later (full build; it never falls in the
       min build). A report accepted in the cycle before that cutoff must be
       granted in the map it plans, and one accepted in the cutoff cycle in
       the next. No map may be sent for a frame whose planning frame took no
       cutoff. The frames between swaps are cut short by slips, so few
       strobes are compared (both builds, long list)
   * - run_enable_swap
     - 64 silent ONUs in preset mode with 16 allocations each, ASSURED on a
       quarter of them, MAXR 400, random weights and no polling. The first
       commit swaps at frame 8, and a second gives every ONU a new PRESET
       for superframe start S. Every allocation in service reports about
       2^20 words in frame S - 2, and a slip 20, 150 or 400 cycles after the
       cutoff of frame S - 1 enters frame S, so the swap takes every ONU out
       of service while that run goes on. STATUS must read the new bank
       with the DBA busy just after the slip and stay busy past the end of
       the swap hold, and ``s_ntc_tready`` must fall only at the two
       cutoffs. The map of the kept cutoff must come whole after the hold
       with eight EqD records and no grant. One allocation of every ONU in
       service, allocation 12 and the last allocation granted are read back
       through the table window in frame S. Each estimate must equal its
       report less its grant in the model's plan of the discarded map, and
       the maps of the next four
       frames are compared with the model. The pass with S = 16 slips
       before the discarded map is opened, and the later ones use S = 24.
       The block queues the EqD records of an opened discarded map again
       behind the updates of a swap that comes with the slip, and the model
       ahead of them, an order the specification leaves open (full build,
       long list)
   * - run_tables_swap
     - the population of run_enable_swap with DEADLINE 20,000. A realign
       enters the swap frame 16 40 cycles (CUTOFF 1) or 300 cycles (CUTOFF 0)
       after the cutoff of frame 15's backlogged run. The swap of the first
       pass changes ASSURED, MAXR and WEIGHT of every SLA entry and keeps
       ONU, FIRST and COUNT, and that of the second raises GUARD of profile
       0 from 32 to 56 and turns on polling (1,000 words, 32 polls, period
       2). STATUS must read the new bank with the DBA busy before the swap
       frame's cutoff, and a report dropped by range sent after the realign
       must be counted only after that cutoff, so the cutoff was kept. Map 18
       must begin with the ONU of the model's rotation after frame 15's run,
       one context per ONU read back in frame 16 must equal the model's, and
       in the second pass map 18's first burst must carry the new overhead
       and a poll of 1,000 words must be granted (full build, long list)
   * - swap_all
     - 1,024 backlogged allocations on 256 ONUs with CUTOFF 0 and DEADLINE
       8,048, then one commit that changes every ONU. By ONU number mod 4 it
       gives a new preset EqD, profile 1 for profile 0, a block of three
       allocations for four, or a block that starts one allocation earlier
       with the allocation its neighbour gave up and profile 2. 64
       allocations report an empty queue from frame cycle 1,698 of the swap
       frame, all accepted at least 100 cycles before the hold, so none may
       get more than POLL_WORDS in the map that frame plans, and some must
       have had more in the map before it. In the
       full build the notice port must go low exactly 2,048 cycles later in
       the swap frame than in the frame before. Every map and strobe against
       the model, every enabled estimate read back against the model about
       once a frame up to the tenth frame after the swap, every map from the
       frame before the swap complete by its deadline with no abort, and an
       EqD update for each ONU with a new preset (both builds, long list)
   * - realign_busy
     - slips on 128 silent ONUs with 1,024 saturated allocations, 19 with
       CUTOFF 0 and 8 with CUTOFF 1, so that the realigned frame takes its
       cutoff in the cycle after the strobe. Each strobe is placed at its own
       offset, from 1,000 cycles before to 64 cycles after the frame cycle in
       which the map of the frame before ended at the framer. The two maps
       planned after each slip must arrive whole, and every record and strobe
       is compared with the model. The allocations polled before the ONUs
       fall silent are backlogged, and every map after a CUTOFF 0 slip must
       carry a grant. By the CUTOFF 1 slips every estimate has aged past
       STALE_FRAMES, so every map must carry exactly POLL_LIMIT grants of
       POLL_WORDS, and STALE must count each reported allocation once. The
       test prints how the map of the slipped frame's own run ended (full
       build in the long list)
   * - realign_backlog
     - the population of realign_busy with CUTOFF 1 and STALE_FRAMES 0 in its
       commit, so no estimate ages and every run stays backlogged. The 19
       slips are placed at the offsets of the CUTOFF 0 slips of
       realign_busy. The two maps planned after each slip must arrive whole
       with grants, every record and strobe is compared with the model, STALE
       must stay 0 and no deadline may be missed (full build in the long
       list)
   * - strobe_passed
     - strobes that a realign passes ahead of strobes on the word of the
       realign cycle. A slip discards every planned frame, so this can only
       happen at the first alignment after ``rst``. The test makes four
       resets, each followed by a free run that the model plans and by a
       first alignment late in frame F, after the map of F + 2 went out.
       Three silent ONUs with fixed grants fill every map, so that the first
       burst puts its reset or lock open strobe, and the last burst of frame
       F its lock close, on the word of the realign cycle (word 1 after a
       lane 1 strobe, word 2 after lane 0), just behind one or two strobes of
       each kind that the new count has passed. The four alignments cover
       both lanes, either kind of the first burst on that word and one or two
       passed strobes ahead of it. The strobes on the
       realign word must fire there in lane 0, BRX_LATE must equal the
       passed strobes by kind of the scoreboard and of the burst-receiver
       model and the count worked out from the layout, and every strobe of
       a delivered map must be compared with the model, have passed or still
       be due, with none missing (full build in the CI list, both builds in
       the long list)
   * - slip_burst
     - eight silent ONUs in preset mode, each with two allocations of FIXED
       300 words and polling off, swapped in at frame 8. Three strobes out of
       place at frame cycles 100, 500 and 900 of frame 10, in lanes 0, 1 and
       0, enter frames 11 to 13 by realigns. A second pass holds a record of
       one map into the frame two on and then slips, slips once in the
       flywheel's word 0 cycle and once in the cycle before it, and follows
       each event by a skipped cutoff, so that no map opens in the ring slot
       again before its frame tag comes round. A third pass holds a record of
       a map while six strobes 40 cycles apart take the frame number six
       frames on, so that the two maps queued behind it have the tags of the
       frames the receiver seeks next. Strobes are counted by the
       frame of their word and must be three per burst of every map delivered
       whole, and none for a discarded frame, up to eight frames after each
       event. Every record and strobe is compared with the model, and
       BRX_LATE and its flag must not change after the slips (full build in
       the CI list, both builds in the long list)
   * - realign_twice
     - the population of map_deadline (1,024 allocations on 256 ONUs) with
       silent ONUs, STALE_FRAMES 0 and one report of a saturated queue from
       every allocation, so every run is backlogged, and seven pinned slots,
       one of them with SIZE 0. Six times, two slips with CUTOFF 1 come within the
       first 1,500 cycles of a run and at least 70 cycles apart, so the cutoff
       of the first realigned frame is kept and the second replaces it. Every
       slot gets a notice for each frame from the cut run's to four frames
       on, and one slot a second notice between the two cutoffs for the
       newer one's frame. The replaced frame must get no map, the cut run's
       map may follow only as a header and an aborted trailer with no record
       when its output had not started, and the next
       three maps must arrive whole with DBA grants and with the pinned words
       the notices ask for. NTC_EXPIRED must count the pinned grants with
       words of every replaced frame, SLIP every slip, and every notice
       counter and NOTICE_MISS must match the model (both builds, long list)
   * - realign_deadline
     - the population of realign_twice with DEADLINE 8,048, first with
       CUTOFF 1 and then with CUTOFF 2,048, a span of 6,000, and the abort
       point of every map at word 12,525 of the frame that plans it, about
       300 cycles after DEADLINE. Each slip comes 40 to 2,500 cycles after a
       cutoff, so the realigned cutoff is kept and its map can be late. That
       map and the next are compared with the model. The change of
       DEADLINE_MISS over the slip must equal the maps that the framer took
       after DEADLINE or saw with the abort mark (a map taken in the DEADLINE
       cycle may count either way), the change of MAP_ABORT the maps with the
       abort mark, and the DEADLINE and ABORT flags must follow. The aborted trailer of a frame
       discarded by the slip counts in MAP_ABORT as well.
       The test fails when no kept cutoff's map was late (both builds, long
       list)
   * - cutoff_drain
     - the population of realign_twice without notices, with CUTOFF 1 in four
       passes and CUTOFF 0 in three. Each pass starts with a slip in
       mid-frame. From
       the cutoff of a frame g on, 2,400 reports are offered in every cycle.
       They wait behind the run of g, and a slip 1,000 to 2,400 cycles into
       frame g keeps the realigned cutoff A behind 512 of them. Their drain
       starts when the run of g ends, and the test prints its length for
       every pass. The block applies one report a cycle, so the FIFO fills
       only behind a run. A second slip is placed 4 to 700 cycles after the
       first report that the port takes again. The realigned cutoff B then
       comes in the cycle of its slip, inside the drain of A or, for the
       700-cycle passes, during the run of A. A pass counts as inside the drain when the port
       takes a report at least 8 cycles after B and before the pause of A's
       run, and the test fails when no pass does. The maps of g + 2 and
       g + 3 may come only as a header and an aborted trailer with no record.
       No frame may get a second map header. Maps g + 4 to g + 6 must arrive
       whole in the frame that plans them, g + 4 after the pause of A's run,
       and every record and strobe is compared with the model. Every report
       must be taken by frame g + 4, and SLIP, RPT_ACCEPTED and RPT_DROP_TAG
       must match the slips made and the model. The model keeps both run
       bounds at 0, because B does not replace A, so it runs A and B at their
       cutoffs in the block's order (both builds, long list)
   * - run_kept_swap
     - 64 silent ONUs in preset mode with 16 allocations each, STALE_FRAMES
       0, polling off, DEADLINE 30,000 and one report of about 2^20 words
       from every allocation, so every run is backlogged. Three passes, each
       with a commit waiting for superframe start C that changes ASSURED,
       MAXR and WEIGHT of every SLA entry and keeps ONU, FIRST and COUNT. The
       second also sets CUTOFF 0, and the third also changes the PRESET of
       ONUs 0 to 62. A first slip 60, 300 or 900 cycles into the run of
       frame C - 2 enters C - 1, whose cutoff is kept, and a second slip 300,
       1,000 or 1,700 cycles before that run ends enters C, so the banks swap
       while the cutoff is kept. The run length is measured in the frame
       before and given to the model as ``run_max`` with 150 cycles to spare.
       One probe report after each cutoff, all to ONU 63, which no commit
       changes, shows the end of each run on RPT_ACCEPTED, because a report
       accepted during a run is applied when the run ends. The run of C - 2
       must be seen in progress after the swap and ended before the cutoff of
       C, and the kept run of C - 1 in progress at that cutoff. STATUS just
       after the swap must show the new bank with the DBA busy. Maps C and
       C + 1 may come only as a header and an aborted trailer with no
       record, map C + 2 must follow the kept run, and maps C + 2 to C + 4
       must arrive whole. One allocation context of every ONU is read back
       in frame C + 1 against the model, and some of ONUs 0 to 62 must hold
       a grant of the kept run. In the third pass map C + 2 may grant ONU 63
       alone. SLIP, DEADLINE_MISS, MAP_ABORT and RPT_ACCEPTED are checked in
       each pass, and the test fails unless every pass made the case (full
       build, long list)

Notice tests
------------

The notice tests drive ``s_ntc`` through ``pk_ntc_src``, which can hold a beat
at a given cycle until it is accepted or offer a new beat in every cycle. The
scoreboard passes every accepted beat to the reference model, which keeps the
notice store, reads it out at each cutoff and compares the pinned bursts and
pinned grants of every map field for field. It also checks that
``s_ntc_tready`` is low exactly in the 32 read-out cycles after each cutoff,
and it allows READY low in the strobe cycle and the next cycle of a realign.
Every test ends by reading NTC_ACCEPTED to NTC_QW_DROP and NOTICE_MISS over
AXI and comparing them with the model's counts. The directed tests also check
their counts and grants against values worked out from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - notice_load
     - a beat offered in every cycle for 12 frames, to all 32 pinned slots on
       two profiles, among 32 saturated allocations whose bursts split around
       the pinned ones; every notice accepted in time becomes a grant of
       exactly its demand (checked by a separate tally in the testbench), and
       the misses by cause are printed. In the min build the same stimulus
       checks that every beat is accepted, nothing is pinned, CAPABILITY bit 0
       is 0 and every counter stays 0 (both builds, long list)
   * - notice_short
     - the body of notice_load with three frames at full load, in both builds
   * - notice_late
     - notices in cycle CUTOFF - 1 (granted) and in the cutoff cycle (held
       through the read-out, then late), for a frame already cut, for the
       horizon's last frame and the one past it, without a slot, with a
       reserved bit, and above SIZE (long list)
   * - notice_corner
     - three notices to one cell in consecutive cycles, saturated demand, and
       a commit between notices and their cutoff that reassigns one slot,
       disables another and takes an ONU out of service, with notices for the
       old and the new owner of one cell (long list)
   * - notice_reset
     - ``rst`` alone with demand stored for 16 frames and a beat on the port,
       a beat offered from the first cycle after ``rst`` falls, and no pinned
       grant from before the reset once the slots are committed again (long
       list)
   * - notice_qw
     - a discovery window over a pinned slot: the pinned burst is dropped and
       counted in NTC_QW_DROP, the other pinned grant of the frame stays, and
       no burst overlaps the window (long list)
   * - notice_expired
     - a slip in mid-frame that takes away the cutoff of the frame, leaving
       the cells of two notices unread. Sixteen frames on, a notice meets one
       of them and the read-out finds the other, and each counts once in
       NTC_EXPIRED, the replacing notice is granted and the unread one is not
       (long list)

Gate-level checks
-----------------

``make gate`` runs one top-level test on the netlist that ``make synth`` writes
(``NETLIST=<file>`` picks another). The netlist replaces the RTL of ``pk_top``,
and the testbench, reference model and scoreboard stay as they are, so every
map record and every strobe is still compared with the model. The default test
is ``strobe_short``, a short form of ``strobe_cross``: eight ONUs on four
profiles with strobe leads past guard and preamble, and six frames of grants
checked after the commit. ``make gate TEST=<name>`` runs another one.

The gate build runs in Verilator with functional models of the ASAP7 RVT cells
and the macro models of ``rtl/common/macros``. ``scripts/gate_cells.sh`` has
Yosys write the cell models into the build folder from the liberty files that
the flow reads for the WC corner (the AO, INVBUF, OA, SIMPLE and SEQ libraries
under ``$FLOW_HOME/platforms/asap7/lib/NLDM``, read with
``read_liberty -ignore_miss_func`` and written with ``write_verilog -noattr``).
That gives 192 cell modules: the combinational and tie cells from their
functions, and the flops and latches from their ff and latch groups. The ten
clock gates (ICG) have no function in the liberty and get no model. The RTL
gates no clock, and a netlist with a clock gate fails the model check, so no
cell has a model written by hand. The module inliner of Verilator takes time
with the square of the instances of one module and took hours on 50,000 flops
of one type, so Yosys also writes a flat copy of the netlist with the models
in place of the cell instances, and Verilator builds that copy. Icarus builds the netlist as it is with the same model file.
``scripts/gate_cells.sh`` fails when Yosys fails, when a cell of the netlist
or a macro has no model, or when a cell is of another threshold variant. Of
the bound checkers only ``pk_inv_chk`` is kept, because it binds to the ports
of ``pk_top``. The others bind to units that the flat netlist no longer has.
The run fails when the netlist or a cell model is missing, when the log has no
pass line, or when the simulator exits non-zero after one.

We compared these models with models built from the gate primitives of the
flow's Verilog cell models, and with the Verilog cell models themselves:

- Each of the 169 combinational cells passed a Yosys SAT miter against its
  primitive model.
- The four flops with primitive models (``DFFHQNx1`` to ``DFFHQNx3`` and
  ``DFFHQx4``) passed an induction proof in Yosys.
- In Icarus, every combinational cell gave the same output as the flow's model
  for every input value of 0, 1 and X.
- In Icarus, the 23 flops and latches took 4,000 random input changes each
  against the flow's models. With 0 and 1 on every pin, the set and reset of
  ``DFFASRHQNx1`` included, no output differed. With X on a data or scan
  input they agree as well.

With X on a clock or enable pin, or on the asynchronous set or reset of
``DFFASRHQNx1``, the Yosys models take a known value where the UDP tables of
the library give X. The RTL has no asynchronous set or reset and no clock
gate, and the testbench drives the clocks, so this does not reach the
start-from-X check.

``make gate`` ran strobe_short on the netlist of ``make synth`` of this
revision and passed in 29 min beside ``bash .ci/run``. The 144 strobes of
48 bursts fired on their words, 18 maps and 242 records matched the model,
and the scoreboard counted 0 errors. ``make xcheck-gate`` passed on the same
netlist, with 4,000 ``clk`` and 1,499 ``s_axil_aclk`` cycles checked after
reset. Other tests and the min build have not been run on a netlist.

The start-from-X check runs in Icarus Verilog 13, because it needs four-state
values. ``dv/xcheck/tb_xcheck.v`` starts with every flop and RAM word at X,
holds ``rst`` and ``s_axil_aresetn``, and then drives the ports with traffic:
register writes and reads (a small configuration, table writes and read-back,
a commit request, then accesses at random addresses), report and notice beats,
well formed and random, frame strobes at the frame period, a toggling
``m_map_tready`` and random PHY measurements and energy. At every falling edge
after the reset it checks each valid, ready and strobe output, ``irq``, and
BRESP, RRESP and RDATA, TLAST and TDATA, and the strobe lanes and profile
while their valid or strobe is high. The first unknown bit fails the run with
the output's name and cycle, and the pass line gives the number of cycles
checked.

``make xcheck`` runs it on the RTL for ``XCHECK_CYCLES`` (20,000) cycles in CI,
and ``make xcheck-gate`` on the netlist for ``XCHECK_GATE_CYCLES`` (4,000)
cycles. ``scripts/xcheck.sh`` also fails when the RTL, a macro model, the
netlist or the cell models set an initial value. The cell models have no
delays.

Timing and layout
-----------------

``make synth`` synthesizes the whole block flat on ASAP7 and times the netlist
with ``syn/sta.tcl`` before placement, at the slow (WC, SS libraries) and fast
(BC, FF libraries) corners, setup and hold. The fake macros have one liberty
view, which serves both corners. The timing comes from OpenSTA's own reports.
For every corner, check and clock, ``report_checks -format slack_only`` gives
the worst slack of each path group that ends at the clock, where the bound
between the clocks forms the group ``path delay``. The log also gives the
failing endpoints per corner and check, ``report_tns``, the ten worst setup
endpoints, the worst setup path into each unit of a flat netlist, and the
standard cells and macros with their area. The full path and endpoint
reports, with the whole path into each unit, are written to
``build/synth/sta``. ``scripts/synth.sh`` takes the worst
slack into each clock, and the run fails unless all eight values (two
clocks, two corners, setup and hold) are present and no setup slack is
negative. Hold slack is reported but does not fail the run, because with
ideal clocks and no wires some flop to macro paths are a few picoseconds short
at BC, and the layout inserts the hold buffers. ``SYNTH_HIERARCHICAL=1`` keeps
the units apart, so the gates are counted per unit too.

``make pnr`` runs the stock OpenROAD flow on ASAP7 for each unit in
``PNR_UNITS``, or for ``UNIT`` alone, from ``syn/config.mk`` and
``syn/constraint.sdc``. The unit is the top of its run, and its ports are
placed as pins. Every unit port gets the minimum and maximum delays of its
port group in the SDC, measured from the clock pin of one of the unit's own
flops (``-reference_pin``). The flop that drives or takes a unit port sits
behind the same clock tree, so taken from the bare clock edge the 20 ps
minimum left every input of pk_rpt 170 to 300 ps short of hold once the tree
was built. Hold is repaired to a margin of 10 ps (50 ps in pk_rpt,
pk_range and pk_map, Layout in the implementation notes), because the routing after
repair can take a few picoseconds back and nothing repairs hold after it. A run passes when every net is routed, the router
reports no DRC violation, and no setup or hold slack is negative at WC or BC.
``scripts/pnr_report.py`` prints one row per run from the flow's reports and
fails when a report, a value or a corner is missing.

.. list-table::
   :header-rows: 1

   * - Port group
     - Maximum delay
     - Minimum delay
   * - ``clk`` ports of pk_top
     - 600 ps
     - 50 ps
   * - ``clk`` ports of a unit run alone
     - 500 ps
     - 20 ps
   * - ``s_axil_aclk`` ports (``s_axil_*`` and ``irq``)
     - 1,500 ps
     - 100 ps
