Known issues
============

Each line is a feature not built yet, a target not met, a test that fails or a
weakness found by reasoning or by a probe, with its reason. Failing tests in
this list also stand in ``dv/known_failures.list``, so they run in CI and are
reported without failing it.

Failing tests
-------------


No other test of the CI list or the long list is known to fail. On the
current RTL (of V21) this holds for the tests that have run on it, listed
below. The long list has not run on it as a whole, and the last whole run of
the CI list was on the RTL of V16 (below). The long list passed 50 of 50 runs
of both builds in one ``make test-long-both`` run on the RTL before V16. On
the RTL of V17 unit_brx, unit_brx_edge, unit_brx_slip and unit_brx_passed
(seeds 1 to 8), unit_tbase, smoke (both builds), strobe_cross, strobe_realign
(long list, both builds), the proof brx_queue, lint of both builds and the
elaboration of the full build have run and passed. On the RTL before V21
realign_twice and realign_deadline passed in both builds, and unit_rpt passed
seeds 1 to 12 (``make test TEST=unit_rpt SEED=n``).

On the current RTL these have run and passed:

- cutoff_drain at seeds 1 and 2 in both builds (``make test-long
  TEST=cutoff_drain SEED=n``)
- unit_plan at seeds 1 to 4 (``make test TEST=unit_plan SEED=n``), and
  unit_rpt, strobe_passed and report_full of the CI list at seed 1
- realign_twice, realign_deadline, strobe_realign, strobe_passed,
  commit_cutoff and swap_deadline of the long list in both builds, and
  realign_busy, realign_backlog and map_deadline in the full build, at seed 1
- lint of both builds and the elaboration of the full build

The fix of V22 changed pk_range_win alone. On its RTL range_slip passed in
both builds with seeds 1 and 2, and unit_range passed with seeds 1 and 2.
range_max, range_log, range_rst, range_split, range_frame_end,
strobe_realign and realign_twice passed in both builds, and range_drift,
range_again and range_short in the full build, each with seed 1
(``make test-long TEST=x``, and ``make test TEST=x`` for unit_range and
range_short). Lint of both builds and the elaboration of the full build also
passed. Every other result on this page that names the current RTL was
measured on the RTL before V22.

Targets and checks not yet run
------------------------------

- ``make pnr`` has a finished layout, with no negative setup or hold slack
  at either corner and no DRC errors, for pk_tbase, pk_ctx, pk_rpt,
  pk_notice, pk_stat, pk_plan, pk_brx, pk_dba and the reduced pk_range and
  pk_mon (Layout in the implementation notes). The layouts of pk_ctx,
  pk_notice and pk_rpt are of the current RTL, pk_plan's is of the RTL
  before V21 and pk_brx's of the RTL before V17. pk_map and the reduced
  pk_csr have no finished layout (next two items), so ``make pnr`` misses its
  target. The layouts ran beside other
  runs, so no run time comes from a quiet machine.
- pk_map has no finished layout after three attempts. The first stopped in
  detailed placement, and the second (halo 2, 25% utilization) left global
  routing with overflow after 22 of its 30 extra iterations and was ended
  for lack of time. The third, with the setting now in ``syn/config.mk``
  (halo 4, 20% utilization, routing layer adjustment 0.20), finished global
  routing with no overflow, using 14.1% of the routing resources and
  1,091,975 um of wire, on a die of 314.3 x 314.3 um with its 64
  register-file macros. Detailed routing reached 10.9 GB within 2 minutes
  and 18.3 GB at its peak, and a memory guard ended it at about 10% of the
  first pass, because the machine has 23 GB. We plan fewer, wider macros,
  for example eight one-port 256 x 256 macros for the two rings, which
  shrinks the die and with it the memory of the router.
- The reduced pk_csr (4 slots) has no finished layout after three attempts.
  The first (40% utilization, 4 threads, RTL before V15) was ended by the
  kernel for lack of memory in detailed routing at 21.3 GB, with 4,832
  violations at 70% of the first pass, the furthest it got. At 55% and 2
  threads the clock tree step failed, because detailed placement could not
  place two leaf clock buffers (DPL-0036, 41,802 cells). At 50%, now the
  setting in ``syn/config.mk``, it failed the same way on one leaf buffer
  (41,231 cells).
- The reduced builds of pk_range and pk_mon are not simulated as whole
  units, and their layouts show area, timing and routability, not function.
  The 32 list entries of the reduced pk_mon are too few for the densest burst
  pattern (53 entries at the peak of mon_dense). The window search of
  pk_range forms the ONU number as the first ONU of the group plus the index
  in it, which is right for any multiple of 16 ONUs, and unit_range runs the
  search alone at 48 ONUs as well as at 256. At 256 ONUs the group size is
  16, so the sum is the concatenation of group and index that the full build
  had before.
- An ONU number of 48 or more on an input of the reduced pk_range indexes
  past its per-ONU vectors. ``verilator --lint-only -Wall
  -DPK_UNIT_ONUS=48 --top-module pk_range`` gives 52 width warnings for these
  indexes, the update queue counts and the value RAM addresses, and one for
  the unused upper address bits, while the flow's own elaboration of the same
  build reports none.
- Hold before placement at the fast corner is -2.3 ps (``make synth``,
  RTL before V21). Its hold report lists 80 endpoints, all write pins of
  register files driven straight from flops, with ideal clocks and no wires:
  48 on the monitor's payload file and 32 on the discovery log of pk_range.
  It is left to the hold repair of the layout. The fake macros have one
  liberty view, used at both corners.
- The reduced pk_csr (``-D PK_UNIT_PINS=4``) drops every write to slots 4
  to 31, so its layout shows area, timing and routability, not function. It
  was linted with Verilator at 2, 4 and 8 slots and is not simulated, and
  its slot count is not checked against the power-of-two rule.
- Without ``PK_UNIT_PINS`` pk_csr is meant to be the same design as before
  the option was added. Yosys (``equiv_make``, ``equiv_simple``,
  ``equiv_induct``) proved pk_csr, pk_csr_check and pk_csr_check_pin each
  equivalent to its earlier RTL, with the other modules as black boxes.
  The same proof of pk_csr_config, which holds the slot registers, did not
  finish in the time given (over 16 min in ``equiv_simple``, 7 min in
  ``equiv_induct``), so that module rests on the tests (unit_csr,
  commit_traffic, commit_index, commit_range_fit, regs_reset, commit_cutoff,
  commit_records, commit_flag_clear and swap_move passed in the full build).
  The harness is not kept in the repository. The synthesis step of the flow
  on the full unit gave 60,807 cells before the option and 60,674 after,
  both with 9,225 flops and 18 macros, so its cell count is not exact enough
  to show that the two are the same. An earlier run of that step gave
  60,468 cells, and the row of 128 ONUs in the implementation notes was
  not measured again.
- pk_mon timed alone (``syn/sta.tcl`` with ``STA_TOP=pk_mon`` on the netlist of
  the unit synthesis given below) has WC setup +497.1 ps and BC hold -10.4 ps
  on 60 endpoints, all write pins of its register files: 54 on the payload
  file at -2.3 ps from the load flops, 6 on the op queue files from unit ports.
  The same run on the unit before the register files gave +427.6 ps and
  +12.1 ps. These endpoints are left to the hold repair of the layout.
- ``make gate`` and ``make xcheck-gate`` have not run to the end with the
  cell models that Yosys now writes from the liberty files. ``make gate`` on
  the netlist of the RTL before V21 verilated it, and its C++ build was ended
  for lack of memory (Gate-level checks in the implementation notes).
- ``make gate`` runs one test, strobe_short, of the full build, with
  two-state Verilator and zero-delay cells. Its first run on a netlist
  failed at cycle 0, because the framer sink took a beat while ``rst`` was
  high and the valid flop still held its random start value; the sink now
  takes no beat in a reset cycle. Cell delays from the layout and the min
  build were not simulated at gate level.
- ``make xcheck-gate`` covers 4,000 cycles after reset, so no grant, receiver
  strobe or map record, and not the min build. ``make xcheck`` covers 20,000
  cycles of the RTL, also without grants. Icarus takes the else branch of an
  ``if`` on X, so the RTL run is optimistic, and the Verilator gate run is
  two-state.
- ``make coverage`` runs the CI list instrumented, and the instrumented
  simulations take about 1.45 times the CPU time of plain ones. Branches no
  test of the CI list takes: the saturating arm of ``mod_sat`` (pk_stat),
  the reset arm of ``frame_tag_reg`` (pk_brx_queue), a read answered with
  SLVERR (pk_csr_axil), and unreachable ``default`` items in pk_csr_axil and
  pk_map. The slip during a plan run in pk_plan, missing from the last
  ``make coverage``, is now taken six times by unit_plan. We saw this in an
  instrumented run of unit_plan alone (``COVERAGE=1 scripts/unit.sh
  unit_plan``, RTL before V21). The figures of ``make coverage`` were not
  measured again.
- The CI run misses the half hour aimed at. Its best time as one run is
  36 min 38 s (``bash .ci/run`` on a clean clone, an earlier revision, little
  else running). On the RTL before V21 its steps took about 2,080 s in two parts
  beside a synthesis, long tests and layouts (CI time in the implementation
  notes), of which the instrumented CI list took 923 s and the mutant table
  985 s. The proof brx_queue takes about 100 s since V17 (22 s before).
- The long list has not run as a whole on the current RTL. It passed as a
  whole, 50 of 50 runs, on the RTL before V16. On the RTL before V21 these
  long tests ran and passed: saturate_64 (seed 7), range_drift,
  map_deadline, notice_load, strobe_realign, strobe_passed and realign_busy
  in the full build, and realign_twice and realign_deadline in both builds.
  The CI list, ``make coverage``, ``make formal``, ``make xcheck``,
  ``make mutants`` and ``make synth`` ran on the RTL before V21 and have not
  run on the current RTL. The tests that have run on it are listed under
  Failing tests.
- pk_mon is still over the 40,000 cells of a unit layout. The synthesis step
  of the flow on the unit alone
  (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk UNIT=pk_mon synth``)
  gives 51,944 cells and 7,493 flops with five register files, against
  88,117 cells and 13,574 flops with the list payload, the decision times and
  the op and suspension queues in flops. Most of the rest is the reset, open,
  close and extent times of the 64 entries and their compares, which a head
  window cannot replace (Arrival monitor in the specification).
  The reduced layout run uses an expected-burst list of 32 entries
  (29,852 cells from the same step with ``VERILOG_TOP_PARAMS="DEPTH 32"``).
  ``make synth SYNTH_HIERARCHICAL=1`` on the RTL before V15 gives pk_mon 53,127
  cells and 7,498 flops (91,210 and 13,899 before the register files).
  pk_csr (64,604) and pk_range (50,079) are also over the limit at full size.
  pk_rpt grew from 6,368 to 17,018 cells with its record of six runs, and the
  moved bits took it from 17,280 to 31,217 cells and from 2,905 to 4,961
  flops while their banks were flops. With one register-file tile per bank,
  the synthesis step of the flow on pk_rpt alone gives 18,469 standard cells,
  3,052 flops and 6 macros, against 31,491, 5,040 and 4 with the banks in
  flops.
- Unit ports in a layout run get assumed budgets of 500 ps maximum and 20 ps
  minimum, not budgets derived from the block, so a port-to-port path in a
  unit keeps 875 ps.
- The crossing bound (``set_max_delay -ignore_clock_latency`` between the
  two clocks) is set between clocks rather than on named flops, because
  synthesis renames the payload flops. STA will therefore not flag a new
  unsynchronized crossing.

Verification gaps
-----------------

- The exact meeting of a commit's swap and a write clearing SWAPPED cannot
  be aimed from the ports, because the crossing of an AXI write to ``clk``
  varies by a cycle. commit_flag_clear sweeps the clearing write around the
  swap from the ports, and only unit_csr lines the two up in the same cycle.
- The proof of pk_csr_event checks the counter rule on three of the 31
  counters. Its SVA twin in the checker covers all 31, in simulation only.
  The handshake proof covers safety only and does not show that a request is
  eventually taken.
- The population applies a change of drift only to maps delivered after the
  change. drift_window therefore moves an ONU out of its window from the next
  delivered map on, and no test moves an arrival while the bursts of a map
  already sent are still due.
- The queue bound of the arrival monitor (Event queues in the specification)
  is argued, not proved. mon_dense runs the densest spacing that the commit
  check admits, a delimiter every 11 words, but without ops of pk_range on
  the ONU-context port (the scan of a swap, ranging results, EqD updates) or
  debug reads of table 5, which the bound also counts. The checker
  assertions fail any push without room in every test.
- The 2,048-cycle cutoff hold of a swap frame is shown long enough at run
  time only. Every top-level RTL simulation fails on a cutoff while pk_range
  still scans the ONUs of a swap, and swap_all changes all 256 ONUs in one
  commit at CUTOFF 0. The bound is not proved, and the gate-level run does
  not check it.
- swap_move reads back the estimate of each allocation but not its history
  words, because a swap leaves the grant and tag of every dropped entry in
  the RAM (Backlog estimate in the specification).
- rogue_early runs one DRIFT_WINDOW (200 bits, a margin of 7 words) on one
  profile set. At the largest DRIFT_WINDOW of 65,535 bits the margin is
  2,048 words, and no test has an ONU early by that much.
- The REFUSE.INDEX rule of PROFILE in the specification was written from what
  the block reports, so the model cannot disagree with the block there. It is
  checked on eleven refused profile sets (seven in commit_profile_index, four
  in unit_csr), not by a sweep of profile values or a proof.
- The cover point ``c_stat_sweep`` is hit by any clear-all sweep after
  initialization, also one without traffic, so it does not show that a sweep
  held back granted or received words. stat_counts starts a clear-all sweep
  in traffic, and unit_stat checks the held updates, but no cover point
  records that meeting.
- stat_counts aims a STAT_LO read at its clear-all sweep, but the read is
  issued after the sweep has ended, and the test then only notes that the
  meeting case was not reached (``make test TEST=stat_counts``, seed 1,
  RTL before V21). A read during a sweep, which must wait for its end and
  return 0, is checked in unit_stat only.
- The commit check has five mutant rows (M21, M74, M75, M76, M78). unit_csr
  kills M75 and M76, and the other three are proved equivalent, so only the
  PROFILE spread and PIN_OVERLAP rules have a mutant that measures how well
  unit_csr catches a fault. The other refusal rules, the start map and the
  pinned order have none.
- The proof of M78 holds because Yosys gives the read past the last profile
  no effect. Verilog leaves that read undefined, so with another synthesis
  tool the mutated search could differ.
- realign_busy and realign_backlog start from 1,024 saturated allocations,
  but their ONUs fall silent a few frames after they enter service, so only
  the 304 allocations polled by then report (the last report in frame 29).
  Every backlogged map carries 320 grants (those 304 and 16 polls), and
  neither test meets the 512-record limit. In realign_busy every estimate
  has aged to 0 by the CUTOFF 1 slips (STALE_FRAMES 64), so these slips meet
  short runs of 16 polls, whose maps end near frame cycle 3,616 instead of
  4,056. realign_backlog turns aging off and realigns at CUTOFF 1 against
  backlogged runs. The figures come from ``make test-long BUILD=full
  TEST=realign_busy`` and ``TEST=realign_backlog`` on the RTL before V21.
- A slip between a cutoff and its decision is tested on first ranging
  windows (range_slip at RANGE_RETRY 1, unit_range at 3) and on a discovery
  window. A retry window dropped this way, and a slip in the cycle of a
  realigned cutoff, which must leave that cutoff's window in place, are not
  tested, and their handling rests on reading the RTL.

Weaknesses
----------

- At a slip pk_brx can grant a ring read in the cycle of the slip pulse and
  issue it one cycle later, when pk_map has already marked the slot dead, so
  it reads a dead slot once. The flush discards the data. The pk_map checker
  constrains only reads of delivered slots, and the ring model of the
  unit_brx testbench accepts a dead slot only in the cycle after the slip
  pulse (seen in unit_brx_slip).
- The realign scan of a first alignment sees only the entries queued by the
  strobe cycle, the head and the 16 FIFO entries, fewer by the ring reads
  still in flight. A strobe at or before the realign word that is not yet
  queued does not leave with the others: a passed one is dropped later as a
  late head and holds up the entries behind it, and one on the realign word
  does not fire and counts as late. The checker asserts that no such entry is
  pushed from the strobe cycle on (``a_realign_queued``). After the realign
  the queue holds only the entries behind that word and refills at one ring
  read a cycle shared by the three kinds, the first new entry some 8 cycles
  later, so the strobes due before then must be among those that stayed.
  With bursts of at least 10 words (M + 1 in the commit check) these are the
  next two. This is reasoned, not measured. unit_brx_passed meets it with up
  to 11 passed strobes of a kind. Only the first alignment after reset
  realigns without a slip, and in pk_top its queues can hold passed entries
  only when the first frame strobe comes after the first map with bursts, at
  least eight frames after reset.
- A queue drops a late entry at once and counts it for BRX_LATE later.
  pk_brx takes one count a cycle in the fixed order reset, open, close, so
  ``ev_late`` comes a cycle or more after the drop, and the close queue's
  count can wait while the other two have counts. The passed entries of a
  first alignment, up to 17 a queue, are counted over as many cycles. The
  checker asserts that each count stays under 32 of its 64.
- A late entry still in the FIFO behind a head that has fired waits until it
  is the head, so it is dropped one cycle later than with a head of its own.
- The drift margin ahead of an extent covers only bursts already in the
  monitor's list. A burst enters the list at least
  ``16 x (M + 1) - (RL_max - OL_min) - 32`` words before its reset word, so
  with a table close to the monitor rule and a large DRIFT_WINDOW an honest
  ONU that is early can still count rogue words. The commit check cannot
  enforce the bound, because DRIFT_WINDOW is a live register. This comes
  from reading the RTL, and no test makes it.
- While ``rx_valid`` is low, ``rx_onu``, ``rx_tag``, ``rx_slot``,
  ``rx_first`` and ``rx_count`` of pk_mon come straight from its register
  file and can change in any cycle, and they are undefined after a cycle in
  which the picked entry was the one being written. pk_stat and the error
  stage use them only with ``rx_valid``.
- The MONITOR refusal also refuses profile sets with short overhead. With
  OPEN_LEAD 8 and CLOSE_LAG 40 the overhead must be at least 11 words, so
  the shortest burst is 12 words, although PROFILE admits an overhead of 4.
  unit_csr shows both sides of that limit.
- A table command that reads an active table (a read, or a shadow write,
  which reads the active entry first) waits during a DBA run for a cycle
  without a DBA read of that table, at most 16 cycles on the SLA table and
  256 on the ONU table. Both bounds rest on the COUNT limit of the commit
  check. unit_csr asserts them with its own driver of the DBA read ports,
  which keeps them as busy as the sweep can. No test measures the wait with
  pk_dba.
- A read of an active table also waits for copy-back, which follows every
  swap, takes about 1,300 cycles and reads only in cycles without a DBA read.
  Such a read can therefore wait far longer than the bounds above. The swap
  frame holds its cutoff until frame cycle 2,048, so copy-back meets DBA
  reads only from a run still in progress at the swap, for example that of a
  kept cutoff after a realign. This comes from reading the RTL, and the wait
  has not been measured.
- The last grant frame is kept in 16 bits, so an allocation that gets no grant
  for 65,536 frames can wait up to POLL_PERIOD frames longer for its poll.
- A request of the AXI crossing can be taken a second time after a reset of
  the ``clk`` side alone. The second take is answered SLVERR while the sweep
  runs and is not applied. The handshake proof allows one take for each
  reset of the destination.
- Mutant M23's text occurs twice in ``pk_csr_bank.v``, so the mutant runner
  finds it by its line number alone. If that line moves, the row drops out
  as gone and needs a new draw.
- pk_plan counts the cutoffs that pk_rpt has neither started nor dropped, to
  tell which cutoff a run belongs to (V19). The count repeats pk_rpt's own
  rule (at most one kept cutoff, never two cutoffs in consecutive cycles), so
  a change of that rule must be made in both units. The assertions of the
  pk_plan checker catch a mismatch in simulation only. pk_plan also uses the
  count to tell when the window list of pk_range already belongs to a newer
  cutoff (V21), which rests on the argument that a cutoff can come between
  ``run_cutoff`` and ``run_start`` only after a slip. No assertion checks
  that argument, because unit_plan also drives a later cutoff there without
  a slip.
- pk_map counts a DEADLINE miss only for a map that pk_plan has opened by
  DEADLINE, so a map that is opened after its DEADLINE and delivered later
  is not counted. Before V21 map g + 4 of cutoff_drain was such a map. Now
  the run of a cutoff inside a drain opens its map once that drain, the
  discarded run and its own drain have ended. DEADLINE lies at least 6,000
  cycles after the cutoff, and a run alone can take up to 6,000 cycles, so
  a long drain ahead of a long run could open the map after DEADLINE. This
  is reasoned, no test makes that case, and pk_map is unchanged.
- Before V21 none of the receiver strobes of a map that came in the frame
  before its own fired. With the fix no map comes that late in any test
  that has run, and we have not found out why those strobes were lost.
- The model cannot see when a run ends, so realign_twice tells it that a run
  lasts from 2,000 to 6,000 cycles and places both realigned cutoffs within
  1,500 cycles of the cutoff whose run they cut. The lower bound rests on
  the run length of about 4,660 cycles given in the specification for 1,024
  backlogged allocations, not on a measurement at the ports. A cutoff
  between the two bounds makes the model report it as not modelled, which
  fails the test rather than judging the block.
- realign_deadline accepts either count of DEADLINE_MISS for a map whose
  trailer is taken in the DEADLINE cycle itself, so that boundary is not
  checked.
- The coverage report takes its counts from the lcov trace of
  ``verilator_coverage``. It marks the line of an ``if`` as hit when only the
  ``else`` arm runs, and it counts a line that two builds share as a branch,
  so its figures are more lenient than a count of Verilator's own branch
  points. The only comparison was made on an earlier revision, where the
  data of ``make coverage`` gave 98.9% of Verilator's branch points (1,395
  of 1,410) against 99.6% in the trace.
- The filter of the coverage report merges points of one kind on one line,
  because the trace gives no column, so a point that one line holds twice is
  counted once. ``hit_l0`` and ``hit_l1`` in ``rtl/units/pk_brx_queue.v``
  are such lines, with a nested ``?:`` whose inner arm picks lane 1 during a
  realignment. The annotated sources in ``build/cov/annotated`` show the
  count of each point.
- The record RAM of pk_map gives its read data straight from the row
  multiplexer, valid only in the data cycle, which pk_map and pk_stat_rx
  respect. Its read pins therefore start a path into the record store of
  pk_stat within one cycle. ``make synth`` times it before placement only,
  and pk_map has no finished layout.
