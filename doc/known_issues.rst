Known issues
============

Each entry is a target not met, a check not run, a test that fails or a
weakness found by reasoning or by a probe, with its reason. Every entry is of
version 1.0, the RTL with V1 to V33 of the design review. A failing test
also stands in ``dv/known_failures.list``, so that it runs in CI and is
reported without failing it.

Failing tests
-------------

No simulation test that was run fails. The CI list of both builds passed
on this revision, and the long list was not run whole on it (below).

Missed targets and checks not run
---------------------------------

- pk_csr and pk_map have no finished layout of this RTL, so their rows in
  the implementation notes are of commit 50c94cb, before V32 and V33
  changed both. The first layout of this pk_csr stopped in the incremental
  global route after the hold repair with GRT-0183 (heap underflow in 3D
  maze routing). The second, at a placement density of 0.56, passed global
  routing with a worst setup slack of +246.7 ps and no negative slack at WC
  there, and was stopped in the first pass of detailed routing, at 40% with
  2,404 violations, because it would not have ended inside the working
  session. The layout of this pk_map ran beside it, left global routing with
  19 setup endpoints it could not repair (WC slack -27.1 ps, on the CRC and
  ``behind_reg`` paths of its serializer) and was stopped in the second pass
  of detailed routing for the same reason. Sign-off at both corners of these
  two units on this RTL is therefore not shown. The gate-level checks ran on
  the netlist of ``make synth`` of this RTL.
- The long list was not run whole on this revision, because the unit
  layouts of the change held the machine. Which of its tests ran is in the
  Verification notes. The min build ran only its CI list.
- The ten minutes aimed at for lint, elaboration and the CI list, and the
  half hour aimed at for the whole of ``bash .ci/run``, are missed (CI time
  in the implementation notes). The list runs only instrumented for
  coverage, and these steps took 2,189 s in the run of ``bash .ci/run`` of
  this revision, of which the instrumented list took 2,155 s, with ``make
  gate`` beside it. The whole run took 3,895 s with 8 cores (1,942 s on the
  revision before, with nothing of that size beside it), so a machine with 2
  cores would miss both by more. A run
  of the list without coverage would repeat every simulation, so CI does not
  make one.
- Two paths of pk_map run between units without a register. The
  ``stat_ring_rd_gnt`` output depends on the ``rec_valid`` and ``map_close``
  inputs in the same cycle, through the ring port arbitration (a row write
  holds a pk_stat read of the same slot), so in pk_top a path runs from
  pk_plan's record register through pk_map into the read request of pk_stat.
  The read address of pk_stat reaches the address pins of the four record
  macros through the same arbitration. ``make synth`` times both in pk_top
  with ideal wires (worst ``clk`` setup slack of the block +162.5 ps at WC),
  and the unit layout of pk_map times them only against the assumed port
  budgets, so no layout has timed them with real wires.
- Layout run times come from a machine running simulations, synthesis and
  other layouts at the same time, not from a quiet one. pk_tbase took 31 min
  with 2 threads beside them, against about 5 min on an idle machine.
- The reduced builds of pk_range, pk_mon and pk_csr are not simulated as
  whole units, so their layouts show area, timing and routability, not
  function. The 32 list entries of the reduced pk_mon are too few for the
  densest burst pattern that the commit check admits (V1 of the design
  review), and the reduced pk_csr drops every write to slots 4 to 31. unit_range runs the window search of
  pk_range alone at 48 ONUs as well as at 256.
- An ONU number of 48 or more on an input of the reduced pk_range indexes
  past its per-ONU vectors. ``verilator --lint-only -Wall -DPK_UNIT_ONUS=48
  --top-module pk_range -f rtl/pk_full.f`` gives 54 width warnings on the
  RTL of this revision for these indexes, the update queue counts and the value RAM
  addresses, and one for the unused upper address bits, while the flow's own
  elaboration reports none.
- Without ``PK_UNIT_PINS`` pk_csr is meant to be the same design as before
  the option was added. Yosys proved pk_csr, pk_csr_check and
  pk_csr_check_pin each equivalent to their RTL before the option, with the
  other modules as black boxes. The same proof of pk_csr_config, which holds
  the slot registers, did not finish (over 16 min in ``equiv_simple``), so
  that module rests on the tests. The harness is not kept.
- pk_csr, pk_mon and pk_range are over the 40,000 cells that one unit layout
  can take on our machines at full size (``make synth
  SYNTH_HIERARCHICAL=1``), so each is laid out at a reduced size. Most of
  pk_mon is the reset, open, close and extent times of its 64 entries and
  their compares, which a head window cannot replace (Arrival monitor in the
  specification).
- ``make synth`` times hold before placement with ideal clocks and no wires,
  so write data and address pins of register files driven straight from
  flops come out short at BC, by 2.3 ps at worst (80 endpoints in ``make
  synth``, 84 in ``make synth SYNTH_HIERARCHICAL=1`` of commit 5902ac7, in the monitor's payload
  file and the discovery log). They are left to the hold repair of the layout,
  and every unit layout of the implementation notes has positive hold slack
  at both corners. The fake macros have one liberty view, used at both
  corners.
- ``make gate`` runs one test, strobe_short, of the full build, with
  two-state Verilator and zero-delay cells. Cell delays from the layout and
  the min build were not simulated at gate level.
- ``make xcheck-gate`` covers 4,000 cycles after reset, so no grant, receiver
  strobe or map record, and not the min build. ``make xcheck`` covers 20,000
  cycles of the RTL, also without grants. Icarus takes the else branch of an
  ``if`` on X, so the RTL run is optimistic, and the Verilator gate run is
  two-state.
- The X check reaches no cutoff, so no DBA run, map, swap or copy-back runs
  in it. A reading of the RTL for registers that are read before their first
  load found more that can pass an unknown to a control output in a gate
  model once that logic runs, and they are not reset: the lookup pipeline of
  pk_rpt and the SLA read data ahead of the drop decision (masked by
  ``d3_valid_reg``), the per-entry close and extent words of pk_mon_list,
  the snapshot and found registers of pk_range_win before the first cutoff,
  and the weight register ahead of the multipliers of pk_dba_pass. Each is
  masked in the RTL, and none has been run at gate level past the window.
- In ``make coverage`` of this revision no test of the CI list takes 16
  branch points. Five are unreachable ``default`` items (pk_csr_axil line
  175, pk_dba 212, pk_map 557, pk_plan 648, pk_plan_obs 244), which are also
  the five lines not hit. The others are the saturating arms of ``mod_sat``
  (pk_stat 197) and of the event counters (pk_csr_event 199), a read
  answered with SLVERR (pk_csr_axil 158), the clamp of a negative corrected
  EqD (pk_mon 576), a RANGE_RETRY of 0 (pk_range_win 486), an update dropped
  at its fetch as no longer wanted, from either queue (pk_range 467 and
  468), and one arm each of pk_map 510, pk_plan 560, pk_plan_obs 180 and
  pk_rpt 478. The annotated sources of the run show which arm.
- Unit ports in a layout run get assumed budgets of 500 ps maximum and 20 ps
  minimum, not budgets derived from the block, so a path between two units
  has not been timed through a layout.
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
- The population works out every arrival when the map of its burst is
  delivered. drift_midburst sets an arrival step before the maps it reaches
  are delivered, so the step lands while bursts of maps already sent are
  still due, but a change of ``drift_bits`` or ``drift_rate`` still applies
  only to maps delivered after it. No test moves an arrival beyond its lock
  window in mid-map.
- The specification does not say how soon a suspension reaches report
  validation. The model suspends an ONU in the cycle of the missing decision
  and drops its later reports as inactive. In a scratch copy of
  drift_midburst with the ONU 1,400 bits late, and so suspended for missing
  bursts, the block accepted one report that the model dropped (RPT_ACCEPTED
  62 against 61), and the first map after the ONU's return granted 300 words
  against the model's 58. By the burst layout that report arrives about two
  cycles after the missing decision. The suite has no such case.
- The queue bound of the arrival monitor (Event queues in the specification)
  is argued, not proved. mon_dense runs the densest spacing that the commit
  check admits, a delimiter every 11 words, but without ops of pk_range on
  the ONU-context port (the scan of a swap, ranging results, EqD updates) or
  debug reads of table 5, which the bound also counts. The checker
  assertions fail any push without room in every test.
- The swap hold of 2,048 cycles is shown to cover the swap scan of pk_range
  at run time only. The cutoff also waits for the scan, so a longer scan
  cannot let a run plan a map on a swap that is not yet applied. It would
  move the cutoff past the hold, though, and shorten the planning span of
  the swap frame, which the commit check measures from ``max(CUTOFF,
  2,048)``. The model does not follow that wait, so its maps would differ
  as well. The scan reads the ONU table only in cycles that neither pk_dba
  nor copy-back uses, so a run still in progress at the swap can lengthen it.
  Every top-level RTL simulation fails when the scan outlasts the hold, and
  swap_all changes all 256 ONUs in one commit at CUTOFF 0. The bound is not
  proved, and the gate-level run does not check it.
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
  held back granted or received words. stat_counts starts two clear-all
  sweeps in traffic, and unit_stat checks the held updates, but no cover point
  records that meeting.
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
  the allocations polled by then report. Every backlogged map carries far
  fewer than 512 grants, and neither test meets the 512-record limit. In
  realign_busy every estimate has aged to 0 by the CUTOFF 1 slips
  (STALE_FRAMES 64), so these slips meet short runs of polls, whose maps end
  well before those of a backlogged run. realign_backlog turns aging off and
  realigns at CUTOFF 1 against backlogged runs.
- range_slip_realign slips in the cycle of a realigned cutoff at CUTOFF 1
  and finds that cutoff's first ranging, retry or discovery window left in
  place. CUTOFF 0 and backlogged runs are not tested with it.
- commit_window_read aims shadow reads across the end of a commit check, but
  a read given during the check waits until the check has ended, and the
  last read of the check returns several cycles before ``chk_busy`` falls, so
  no window read returns while a read of the check is in flight. The window
  assertions of the pk_csr checker (``a_win_sh_own_gnt``, ``a_win_wait_hold``,
  ``a_win_wait_data``, ``a_win_wait_load``) rebuild the window's grant and
  its three-cycle read pipeline from the same signals as the RTL. They cannot
  see a change in the read latency of the bank, and none checks that the
  window leaves W_SH_WAIT, so a hang there would end a test only at its
  watchdog.
- ``a_payload_stable`` of the pk_csr checker is off while
  ``s_axil_aresetn`` is low, so it does not see a payload register that an
  AXI-only reset would change under a request in flight. reset_axi_write is
  the only check of that case.
- slip_burst holds a record of a map at the framer into the frame two on, but
  not its trailer, because the framer sink and the scoreboard fail a trailer
  taken after the abort point, so they cannot check the map that the
  specification delivers without strobes in that case.
- A swap that takes an ONU out of preset mode withdraws its queued update
  (ONU modes in the specification). An update of that ONU that is already in
  a planned map when the swap comes, and whose map is then aborted, is queued
  again at the back by the model, and the specification does not say whether
  it must be. No test makes that case, and none withdraws a queued ranging
  result by a swap from MODE 1 to 0.
- The model clears the drift sum when a block closes, while the
  specification keeps the block's mean there with a count of 0 until the
  accumulator restarts. No test reads table 5 during a hold, so the two are
  never compared there.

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
- A read of an active table also waits while copy-back copies that table,
  which takes about 1,300 cycles and reads only in cycles without a DBA read.
  Copy-back starts once the runs that plan from the bank of before the swap
  have ended, and no cutoff comes until 2,048 cycles after the start of a
  swap frame, also when a realign enters a new frame in that time. Copy-back
  therefore meets DBA reads only when those runs end less than about 1,300
  cycles before the swap frame's cutoff, or after it. An example is the run
  of the frame before, when a realign enters the swap frame soon after that
  frame's cutoff. The run of the swap frame then reads the table while
  copy-back copies it, so such a read can wait far longer than the bounds
  above. This comes from reading the RTL, and the wait has not been
  measured.
- pk_range keeps one queued bit per ONU for each update queue. An ONU with an
  entry in both queues whose entry in one is sent keeps the other marked as
  queued until it drains, so a later update for it (a drift correction, a
  preset that a swap gives it, or the update of an aborted map queued again)
  takes that older entry's place rather than joining the back of the queue.
  No swap is needed for the case: an ONU in service with a drift correction
  queued, then suspended in MODE 1 and ranged again, has an entry in both.
  This comes from reading the RTL, and no test makes the case.
- A second swap that changes an ONU whose table read of the first scan is
  still in flight lets that read clear the hold, so the ONU can be sent with
  the first swap's PRESET, or sent again when the second scan reads it. Swaps
  are kept apart by the commit check and copy-back, about 2,000 cycles or
  more, and the scan ends well within that in every test, but the scan length
  is not bounded by a proof. The checker clears its own mark of a replaced
  ONU on any read response for it, so it would not see this case. In the same
  case ``range_swap_busy``, which follows the hold bits, can fall before the
  second scan has read that ONU, so only the swap hold of 2,048 cycles then
  keeps the cutoff back.
- ``a_replaced_head_stays`` and ``a_replaced_fetch_stays`` of the pk_range
  checker hold that a replaced entry does not leave before its new table
  read. They do not check its place after the read, the value then sent, or
  that no second entry is pushed. swap_update_order checks those at the ports
  for the cases it builds.
- The last grant frame is kept in 16 bits, so an allocation that gets no grant
  for 65,536 frames can wait up to POLL_PERIOD frames longer for its poll.
- A request of the AXI crossing can be taken a second time after a reset of
  the ``clk`` side alone. The second take is answered SLVERR while the sweep
  runs and is not applied. The handshake proof allows one take for each
  reset of the destination.
- The text of mutant M23 occurs three times in ``pk_csr_bank.v``, that of M73
  twice in ``pk_map.v`` and that of M78 twice in ``pk_csr_check_profile.v``,
  so the mutant runner finds each by its
  line number alone. If such a line moves, its row must be given its new
  line number by hand.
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
- A map held at the framer can still lose its strobes. pk_brx passes frame
  T once frame T + 2 begins, so if the framer holds a trailer presented
  before the abort point until then, the map is delivered but none of its
  strobes fire. The specification states this, and no test makes the case.
  Also, the abort point of a map is compared with the frame number modulo 8,
  so a header held at the head of the send queue for more than about three
  frames would escape the abort check. This is reasoned from the RTL and not
  tested.
- The model keeps no count of DEADLINE_MISS. The tests that read it work the
  count out from what the framer sink saw, and a map opened dead by the open
  rule (V24) is made only by unit_map_late, never by a top-level test. The
  scoreboard cannot see when a map is opened, so it accepts an abort before
  the abort point for any map whose header first shows in frame T - 1 or
  later, which would also let a wrong early abort of a live map held at the
  framer into frame T - 1 pass. The framer sink of the testbench still fails
  any abort before the abort point, so a top-level test that made a map
  opened dead would fail there until the sink follows the open rule.
- The serializer of pk_map starts a map once pk_plan has closed it, as the
  specification gives the map timing (cutoff_drain and realign_deadline
  check it), so it never reads a slot that is still being written. A map
  started before its close would let the header leave before a slip that
  discards the run, and the late maps of kept cutoffs would no longer miss
  DEADLINE, which those two tests check. The writer-wins rule of the ring therefore only ever holds a pk_stat read,
  which unit_map drives on purpose, and no top-level test makes that case.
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
  points. The two counts have not been compared on the release RTL.
- The filter of the coverage report merges points of one kind on one line,
  because the trace gives no column, so a point that one line holds twice is
  counted once. ``hit_l0`` and ``hit_l1`` in ``rtl/units/pk_brx_queue.v``
  are such lines, with a nested ``?:`` whose inner arm picks lane 1 during a
  realignment. The annotated sources in ``build/cov/annotated`` show the
  count of each point.
- A framer that holds a presented trailer of map T past the cutoff of frame
  T+2 is outside the specification (Frame timeline), and pk_map does not
  handle it. The planner then opens map T+4 in the ring slot that still holds
  map T, with four maps already queued, and ``a_queue_room`` of the pk_map
  checker fires. When map T is finally delivered, its end is taken for map
  T+4: the slot of T+4 is marked sent, so DEADLINE_MISS does not count frame
  T+4 if that map is late, and ``done_tag`` names T+4, so the work that
  follows a delivered map (statistics, EqD update retirement) is probably
  applied to the wrong frame. This was seen on the RTL before V26 with a probe
  (a copy of smoke that holds the trailer of map 8 from frame 6 to frame 10,
  cycle 59,990) that is not in the suite, and the effect of ``done_tag``
  comes from reading the RTL. A fix needs pk_map to keep the end of a map with
  its own tag, or to refuse a new map while its slot is held.
- Copy-back waits for the runs that plan from the bank of before a swap, and
  while it copies, reads of the active table by pk_rpt (report validation)
  and by pk_range wait for it, for about 1,030 cycles. When a realign enters
  the swap frame soon after a cutoff and that run ends before the swap
  frame's cutoff, copy-back can overlap the drain of the swap frame's cutoff
  and start its run up to about 1,000 cycles late, which takes from the
  6,000 cycles the commit check allows between the cutoff and DEADLINE. Before
  copy-back waited, it always ended inside the swap hold. This comes from
  reading the RTL and has not been measured.
- When a slip comes with a realign into a swap frame that changes the PRESET
  of ONUs whose EqD updates sit in a map already opened and then discarded,
  the block queues those updates again behind the updates of the swap, and
  the model ahead of them. The specification does not give the order.
  run_enable_swap therefore slips before the discarded map is opened in its
  first pass and uses a swap frame after the first swap's updates have gone
  out in the others. Which order is right, and whether a re-queued update can
  carry the PRESET that the swap replaced, has not been worked out.
