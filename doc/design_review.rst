Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan added five cases (S1
to S5). The table keeps each finding, its severity, what the design does about
it and what covers it. A finding whose cover is not in place says so.

A top-level test is named as in ``dv/tests.list``, with the list of
``dv/ci.list`` that runs it when that is the long list only. A unit test is
named as in ``dv/unit/units.list``, with the case of its testbench or a short
description in parentheses. Assertions carry their labels in ``dv/checkers``,
proofs are the folders under ``dv/formal`` and mutants the rows of
``dv/mutants.tsv``. We looked up every cover below on the release tree and
read the RTL of each fix far enough to tell that its cover checks what the row
says. No test was run for this check. The runs that have passed on the
release RTL are given in Known issues.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Admission compared fixed plus assured with the whole frame only, so a
       pinned slot, split reserves or a quiet window left pass 2 short every
       frame.
     - serious
     - The admission sum also counts pinned slots with their overhead, one
       split reserve per obstacle, QW_ALLOW and the polling budget.
     - unit_csr (ADMISSION refusal at its bound, with a split reserve, QW_ALLOW
       and the polling budget), commit_traffic (ADMISSION refusal with a
       pinned slot and QW_ALLOW), admission_pinned (long list, both
       builds: a table exactly at the bound with three pinned slots, a quiet
       window of QW_ALLOW and the whole polling budget is accepted, one more
       word of assured rate is refused, and every allocation gets its rate in
       every map with all reserves in use)
   * - R2
     - Grant records were never counted, so 1,024 assured allocations lost
       half their assured words for good and the rotation starved the rest.
     - serious
     - The check bounds the record count to 512, the rotation restarts at the
       first ONU cut in any pass, and a cut leaves its whole words in the
       assured credit.
     - unit_csr (RECORDS refusal at 513 records), commit_records (long list:
       513 records refused, 512 swapped in), unit_dba (rec512), rotation_512
       (long list)
   * - R3
     - Surplus that a capped allocation could not use passed to its neighbour,
       which got 65% over its weight every frame.
     - serious
     - No pass-on. Pass 2 classifies allocations as limited or open and the
       share divides what is left over the open weight.
     - unit_dba (capped), surplus_capped
   * - R4
     - The pass-3 loop was three carry chains in series, about 3.3 ns against
       1.875 ns.
     - serious
     - The loop is precompute and select: one subtract whose sign picks the
       result.
     - ``make pnr UNIT=pk_dba``: routed with no DRC violation, setup slack
       +360.5 ps at WC and +904.1 ps at BC, hold slack +9.3 ps and +10.9 ps.
       ``make synth``:
       the worst setup path into u_dba at WC has +400.9 ps
   * - R5
     - A 6-bit share lost up to W/64 words, so 1,024 saturated allocations
       reached only 87.8% payload.
     - serious
     - The share has 18 fractional bits and the deficit 8.
     - share_1024 (long list), saturate_64 (long list), unit_dba (sat64)
   * - R6
     - Notice cells without owner and tag sent demand to the wrong allocation
       after a commit, a cutoff or a slip.
     - serious
     - Cells hold the allocation and a 5-bit frame tag, and the read-out runs
       behind earlier notices.
     - unit_notice (expired and reassigned cells, a table change between a
       notice and its cutoff, notices in the cycle before the cutoff, a slip)
   * - R7
     - Pinned grants went to suspended and unranged ONUs.
     - serious
     - The read-out drops a pinned grant whose ONU is clear in the
       grant-enable vector.
     - unit_notice (read-out with ONUs clear in the grant-enable vector)
   * - R8
     - Nothing polled an allocation with a zero or stale estimate, so it could
       never report again.
     - serious
     - Pass 1 gives POLL_WORDS to an allocation without a grant for
       POLL_PERIOD frames, at most POLL_LIMIT per frame.
     - poll_zero, unit_dba (zero_est_poll)
   * - R9
     - After an AXI-only reset a stale acknowledge completed a new access.
     - serious
     - The ``clk`` side exports a synchronized busy level, and the slave waits
       for it low after a full round trip.
     - unit_common (hs, the handshake with resets of either side), the hs
       proof of ``make formal``, reset_axi_inflight
   * - R10
     - Every unit treated a planned map as delivered, so a slip or long
       backpressure acted on maps the ONUs never got.
     - serious
     - Undelivered maps are aborted at the abort point and their frames
       skipped. EqD updates retire only on delivery.
     - unit_map (abort and slip), unit_range (requeue on abort), map_backpressure
   * - R11
     - Unbounded cutoff and deadline let a run cross a swap.
     - minor
     - The check bounds both, so that without a realign a run ends in the
       frame of its cutoff. A run keeps the frame, the grant-enable vector
       and the bank of its own cutoff to its end, also across a swap that a
       realign brings (V32).
     - unit_csr (TIMELINE refusal), unit_dba (in every case ``tb_frame``
       steps by one after the cutoff in about half of the runs, and every
       context is compared with the model), cutoff_swap (long list, both
       builds: the largest admitted CUTOFF and DEADLINE in force across two
       table swaps under backlog, every map against the tables of its run,
       one past each bound refused, no realign). A run that a realign
       carries across a swap is covered under V32 (run_enable_swap,
       run_tables_swap, run_kept_swap, unit_rpt, unit_csr)
   * - R12
     - A report from a burst late in frame N, applied in N+1, subtracted only
       one frame of grants.
     - minor
     - Reports carry the frame of their burst, and the history holds three
       planned frames.
     - unit_ctx (history rule of the report op), model (self-test of the
       reference model), saturate_64 (long list)
   * - R13
     - Pinned grants never reduced the estimate.
     - minor
     - Pinned grants are applied to the estimate before pass 1.
     - unit_dba (random and pin_repeat: random pinned grants against its
       model of the DBA, which takes them off the estimate in pass 1 and keeps
       them in the history. The allocations are drawn at random, so the case
       is reached by chance and not counted)
   * - R14
     - The ranging grant was chosen first, so a maximum-EqD window started in
       a frame whose map had left.
     - minor
     - The window opens in the frame being planned and the grant is EQD_MAX
       later.
     - unit_range (EqD at exactly EQD_MAX, two-part windows, a grant moved
       past the frame end), unit_plan (window parts and records), range_max
       (long list)
   * - S1
     - When the overhead of the ONUs waiting for surplus exceeds the capacity
       left after pass 2 (100 ONUs at 700 assured words and 156 surplus-only
       ONUs, 128 words of overhead), the share is zero for good and 17% of
       every frame stays idle.
     - serious
     - The overhead charged in the share is capped at half of the capacity
       left, so the share is positive. Pass 3 then serves ONUs in sweep order
       until the capacity is gone, and the first ONU left out is cut and
       starts the next run.
     - unit_dba (ovh_exceed: every assured ONU keeps 700 words, some
       surplus-only ONU is served in every frame and all are served within
       12 frames)
   * - S2
     - With every allocation limited the open weight is zero, the divider
       result is undefined, and the first ONU can take all surplus for good.
     - serious
     - A zero divisor gives a zero share, which makes every allocation open in
       the next run. When the limited room plus overhead exceeds the capacity
       left, every classified allocation is open and the share divides by
       their total weight.
     - unit_dba (zero_div: a zero divisor occurs in the light phase and
       heavy-load grants then follow the weights)
   * - S3
     - Ranging an ONU that still applies an old EqD gives an EqD near zero and
       its bursts land on other ONUs.
     - serious
     - A ranging grant is always answered with EqD 0, and the testbench's ONU
       model must do the same.
     - unit_range (window phase), range_again (long list: an ONU suspended
       for missing bursts, and one after ``rst`` alone, ranged again to the
       same EqD) and range_rst (long list: three ONUs that hold a stale EqD
       and whose windows were cut short by ``rst`` alone, each then ranged to
       its own required EqD, as a first ranging gives it)
   * - S4
     - A later commit of an unrelated change re-sent a preset ONU's table EqD
       and undid drift corrections.
     - serious
     - A preset EqD is loaded, and the ONU re-enters service through it, only
       when a swap changes the ONU's MODE or PRESET.
     - unit_range (an in-service preset ONU with a changed EqD keeps state
       and EqD across a later swap)
   * - S5
     - A map delivered after the ONUs could still obey it counted as sent,
       so healthy ONUs were counted missing and suspended.
     - serious
     - The abort point lies T_EQ + TX_LATENCY before the frame, and the
       commit check keeps it after the deadline.
     - unit_map (abort at the lead it is given before the frame, one lead
       placing the abort point in the planning frame), unit_csr (TIMELINE
       refusals of an abort lead too low and too high, and the abort lead of
       T_EQ + TX_LATENCY at its bound), map_backpressure

Findings from verification
--------------------------

Verification found the cases below in the design as built. Every fix below is
in the RTL of this revision except that of V10, whose RAM was replaced by
V23. The fix of V12 is narrowed by V14, and the cutoff hold of V6 is
extended by V31.

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - More than about 16 bursts within 640 words overflowed the monitor's
       32-entry list, and a burst whose reset word came before the lock open
       of the burst 16 places earlier was not yet known when its energy
       arrived, so honest energy counted as rogue.
     - serious
     - The list holds 64 bursts, and the commit check refuses a profile set
       whose lead spread or burst length would outgrow it (reason 12,
       MONITOR).
     - mon_dense (long list: 64 one-word bursts per frame), unit_csr (both
       sides of each MONITOR line)
   * - V2
     - Energy of an honest ONU a few bits late fell into the guard after its
       burst and counted as rogue (546 words in range_drift).
     - medium
     - The rogue rule allows ceil(DRIFT_WINDOW / 32) words after every
       extent, also after the entry has retired.
     - range_drift (long list: no rogue word), drift_window (the injected
       rogue words exactly), unit_mon
   * - V3
     - A full op, reset or suspension queue of the monitor dropped an entry
       with nothing to show it.
     - medium
     - The queues hold 64, 32 and 64 entries, sized by the bound that the
       specification derives from the shortest legal burst.
     - mon_dense (long list), with the queue-room assertions of the monitor
       checker (``a_op_room``, ``a_reset_room`` and ``a_susp_room``), bound
       in every test that contains pk_mon
   * - V4
     - A two-part window whose second part was shorter than DELIM(0) + 8 -
       CLOSE_LAG(0) words closed the lock before the frame end.
     - medium
     - The MONITOR refusal requires CLOSE_LAG(0) of at least DELIM(0) + 8.
     - range_split (long list), unit_csr (MONITOR refusal of a window close
       one word short)
   * - V5
     - With QW_ALLOW 0 (its reset value) no ranging window fits, and an ONU
       in MODE 1 waited for ever.
     - serious
     - The commit check refuses a table with an ONU in MODE 1 when no
       ranging window fits (reason 11, RANGE_FIT).
     - commit_range_fit, unit_csr
   * - V6
     - A commit with CUTOFF 0 or 1, or one raising CUTOFF from 0, put the
       cutoff next to the swap, so pk_notice, pk_range and the model read
       different tables in that frame.
     - serious
     - A swap frame takes its cutoff no earlier than frame cycle 2,048.
     - commit_cutoff (long list), unit_tbase
   * - V7
     - REFUSE.INDEX was not exact for a table with several overlaps.
     - minor
     - The specification gives one rule per reason, and the model follows
       it. The start map of the commit check keeps the longest block at a
       shared FIRST, so a block that starts inside it is found.
     - commit_index (both builds), unit_csr (six overlap shapes), model
   * - V8
     - History entries carried a 3-bit frame tag, so an ONU back after more
       than 8 frames out of service had its estimate reduced by old grants.
     - serious
     - pk_rpt keeps the frame, history slot and grant-enable vector of the
       last six runs and marks the entries a report may use. pk_ctx
       subtracts only marked entries with the expected tag.
     - report_return (long list: ONU 0 out for exactly 9, 17 and 100 frames,
       every estimate on its return against the model), unit_rpt, unit_ctx
   * - V9
     - ``s_ntc_tready`` followed a 17-bit compare of the frame cycle into
       the port.
     - minor
     - pk_tbase registers the cutoff of the next cycle, and the ready is an
       AND of flops.
     - unit_tbase (``a_cutoff_soon_exact`` of the pk_tbase checker),
       unit_notice (the ready rule), notice_short and the notice tests of the
       long list, whose scoreboard checks ``s_ntc_tready`` in every cycle
   * - V10
     - The read address of the map record RAM reached all 32 tiles from the
       map state in one cycle, the worst path of the block.
     - minor
     - The record RAM registered its requests at the tiles and dropped its
       read-data register, so a read still took two cycles. V23 replaced
       that RAM with four one-port macros per ring (V23), and no unit sets
       ``REQ_REG`` of ``pk_ram_1r1w`` any more. The serializer's row address
       now reaches one macro per slot.
     - ``make synth``: worst setup slack of ``clk`` +183.1 ps at WC into
       pk_map in the flat netlist, on a path into its CRC register.
       ``make pnr UNIT=pk_map``: +20.9 ps at WC. A layout before V26 had +58.6 ps on a path ending at an
       address pin of a record macro. The read address of pk_stat passes
       through the port arbitration of pk_map without a register, and the
       layout times it only against the assumed port budgets (Known issues).
       unit_common (ram, the registered-request harnesses) still tests the
       unused option
   * - V11
     - A swap frame holds its cutoff until frame cycle 2,048, but the commit
       check admitted CUTOFF 0 with DEADLINE 6,000. A complete map takes about
       4,660 cycles from the cutoff, so the map planned in every swap frame
       missed the deadline.
     - medium
     - The TIMELINE rule measures the span from the later of CUTOFF and
       2,048 (DEADLINE - max(CUTOFF, 2,048) of at least 6,000).
     - swap_deadline (long list: 8,047 refused, 8,048 with 512 records in
       two swap frames, both builds), unit_csr
   * - V12
     - pk_rpt judged which run wrote a history entry from the report's
       current ONU. After a commit that moved an allocation to another ONU,
       or changed FIRST or COUNT of its ONU, a report could subtract grants
       planned under the old table, and the estimate and the grant were
       wrong for a few frames.
     - medium
     - A swap drops the history of every allocation: an entry written by a
       run that started before the swap counts only for a report accepted
       before the swap frame. V14 keeps the history of allocations that the
       swap leaves in place.
     - swap_move (two moved allocations and a moved block, every estimate
       against the model, both builds), unit_rpt
   * - V13
     - The rogue rule widened each extent at its end only. An honest ONU
       early by DRIFT_WINDOW counted rogue words unless RESET_LEAD was at
       least PREAMBLE + ceil(DRIFT_WINDOW / 32), which the commit check
       cannot enforce because DRIFT_WINDOW is live.
     - medium
     - The extent is widened at its start by the same drift margin.
     - rogue_early (ONUs a whole drift window early and late with
       RESET_LEAD equal to PREAMBLE), drift_window, unit_mon
   * - V14
     - The fix of V12 dropped the history of every allocation at a swap, also
       of those the swap left alone. For up to four frames after the swap a
       report set an estimate that still held grants planned before it, and
       the allocation could be granted that backlog a second time.
     - medium
     - pk_csr compares each SLA and ONU shadow write with the active entry and
       gives pk_rpt a moved bit per allocation and a moved-block bit per ONU.
       Runs before the swap count for an allocation enabled in both tables,
       on the same ONU, whose ONU kept FIRST and COUNT. Each bank of moved
       bits is a register-file tile in pk_rpt, written one bit at a time
       through its write mask, with the same timing at the ports.
     - unit_rpt (rpt: random swaps that keep, move and disable allocations
       and move blocks; rpt_keep: two swaps, each keeping one allocation and
       moving another), unit_common (narrow writes of the RAM wrapper),
       unit_csr (moved bits and blocks of two commits),
       swap_keep and swap_move (every estimate against the model of this
       rule, full build in the CI list and both builds in the long list)
   * - V15
     - A realign whose cutoff came before ``dba_done`` of the run before got
       no run, because pk_rpt dropped that cutoff, and no map. pk_dba
       latched the new frame in the middle of its run, so pass 3 read and
       wrote the history of another slot, and pk_plan placed records past
       the frame end. pk_rpt could also start a run before pk_plan had
       closed the run before.
     - serious
     - pk_rpt keeps a cutoff that comes during a run and starts its drain at
       ``dba_done``. It gives pk_dba the run's frame when a drain starts,
       and pulses ``rpt_drained`` only while pk_plan is idle.
     - realign_busy (long list: 19 slips with CUTOFF 0 around the end of a
       backlogged map and 8 with CUTOFF 1 after the estimates aged, every
       record and strobe against the model, full build), realign_backlog
       (long list: 19 slips with CUTOFF 1 against backlogged runs, full
       build), strobe_realign (long list), map_deadline (long list),
       unit_rpt, unit_plan
   * - V16
     - pk_brx decided the strobes of the realign cycle in the strobe cycle,
       from the flywheel, because it sees the frame strobe only through the
       input register of pk_tbase. A strobe on the word of that cycle was
       dropped as late, and a strobe due there on the old count still fired,
       also at a slip.
     - medium
     - pk_tbase gives pk_brx the realign of the next cycle, which selects in
       front of the fire flops the strobe of the realign word or nothing at a
       slip. An entry that fires stays in the head for a cycle, so a realign
       that passes it over takes it back into a second slot, and the entry
       behind it is compared from the FIFO.
     - unit_brx_edge (a first alignment with a strobe on the new word and the
       next in lane 1 after it, and one due on the old count), unit_brx_slip
       (a slip strobe in either lane with a strobe due on the old count or one
       on the word of the realign cycle), unit_brx (brx_realign), unit_tbase,
       strobe_realign (long list), strobe_cross
   * - V17
     - pk_brx decided the fire of the realign cycle from the one entry it
       compared in the strobe cycle, the head or the FIFO entry behind a head
       that had fired. When the new time had passed that entry but the old
       count had not reached it, a strobe behind it on the word of the
       realign cycle did not fire and counted in BRX_LATE, and the passed
       entries left one a cycle, each holding up the entries behind it.
     - medium
     - In the strobe cycle of a first alignment each queue compares its head
       and all 16 FIFO entries with the word of the realign cycle in both
       lanes. The passed entries and the one on that word are a front run of
       the queue, and all of them leave at the realign: the one on the word
       fires in lane 0 of the realign cycle, and the passed ones join a count
       that feeds BRX_LATE. The lane and the realign term pick the read
       pointer, FIFO count, slot valid bits and head state of either lane in
       front of their flops. Every strobe up to that word must be queued by
       the strobe cycle, which the checker asserts (``a_realign_queued``).
     - unit_brx_passed (1 to 11 passed strobes of each kind ahead of one on
       the realign word, in both lanes), strobe_passed (top level, first
       alignments with strobes queued behind entries the new time has passed,
       every strobe against the model, both builds), unit_brx (brx_realign),
       unit_brx_edge, strobe_realign (long list)
   * - V18
     - Two realigns within one run gave two cutoffs during it. pk_rpt kept
       the second in place of the first, so the first frame got no run, but
       the pinned list that pk_notice had read out for it stayed in the list
       FIFO. The next run took that list as its own and placed its grants in
       another frame, and two lists could overfill the 40-entry FIFO. A
       read-out cut short by a cutoff ended its list with no last beat and
       read the new frame's row in its last steps, and two read-outs 32
       cycles apart lost a grant at the list input. The specification did
       not say that the map of a kept cutoff can miss DEADLINE, and it gave
       two rules for a frame discarded by a slip during its run (no map, or
       a header and an aborted trailer).
     - serious
     - pk_rpt pulses ``cutoff_drop`` when a cutoff replaces the kept one.
       pk_notice keeps each list in a bank of its own, clears the bank of the
       dropped list, hides it from pk_plan until then and counts each of its
       grants in NTC_EXPIRED. The last step of a read-out carries the last
       mark on its own beat, and each step carries the tag of its frame. The
       specification gives the drop, its counts and the lateness of a kept
       cutoff's map (Frame timeline), and lets a frame discarded before its
       map is sent have either outcome, as far as the planner has gone, with
       the aborted trailer counted in MAP_ABORT (Time base).
     - unit_notice (notice_drop: realigns 1 to 160 cycles after a cutoff
       during runs modelled on pk_rpt, drops behind a list not yet read, runs
       that start during a drop, read-outs cut short and back to back, every
       list and count against the model), unit_rpt (rpt_drop: two cutoffs in
       a run, a cutoff in the cycle of ``dba_done`` with one kept, two cutoffs
       in a long drain), realign_twice and realign_deadline (long list,
       both builds)
   * - V19
     - A realign cutoff that came while pk_rpt still drained for the cutoff
       before it was kept, but pk_plan latched the newer frame at
       ``tb_cutoff`` and took the slip of that cycle as belonging to the new
       time. The run that started next, which pk_dba planned for the earlier
       frame, was not discarded and went out as the map of the newer frame,
       and the run of the kept cutoff sent a second map for that frame. A
       later cutoff without a slip in the same place also gave the run the
       newer frame.
     - serious
     - pk_plan latches its frame from ``run_frame`` at ``run_cutoff``, as
       pk_dba does. It keeps a slip flag for the newest cutoff and one for
       the cutoff before it, and counts the cutoffs that pk_rpt has neither
       started nor dropped, so that at ``run_cutoff`` it takes the flag of
       the run's own cutoff. That flag collects later slips until the
       observation step ends. pk_rpt is unchanged.
     - unit_plan (a realign cutoff with its slip between ``run_cutoff`` and
       ``run_start``, a later cutoff alone there, and a realign cutoff that a
       later one replaces with ``cutoff_drop``, each followed by the run of
       the kept cutoff), and the assertions of the pk_plan checker on the
       count of waiting cutoffs (``a_cut_started``, ``a_cut_dropped`` and
       ``a_cut_pending``) in every test that contains pk_plan
   * - V20
     - Two registers of the table window showed bits that the register map
       gives as reading 0. TBL_CMD read back the whole word of its last
       command, so a read of SLA shadow entry 0 written as 0x0000_FC00 read
       back 0x0000_FC00. A read of an ONU context (table 5) showed bit 30,
       which the monitor sets when a drift block closes, so after a block
       that makes a correction bits 30 and 31 both read 1 until the ONU's
       next monitor op.
     - minor
     - pk_csr_table keeps only INDEX, TABLE and WRITE of a command. pk_ctx
       answers a debug read of an ONU context with the listed fields only,
       and the entry keeps bit 30 for the monitor.
     - regs_reset (a read command with every unlisted bit of TBL_CMD set,
       both builds), unit_ctx (a monitor op that closes a one-sample block,
       then a debug read of the ONU, and random monitor ops against the
       model)
   * - V21
     - A realigned cutoff B that came while pk_rpt drained the reports of an
       earlier cutoff A, before A's run started, left pk_plan a frame behind.
       pk_range holds one quiet window list and replaced A's with B's at B,
       so the discarded run of A took B's list, and the run of B waited in
       the observation step for the list of the next cutoff. With 1,024
       backlogged allocations at CUTOFF 1, map g + 4 came in frame cycle
       3,982 of frame g + 3 instead of frame g + 2, none of its strobes fired,
       the report port stayed closed until the cutoff of g + 3, and every
       later map came a frame late until a later slip. DEADLINE_MISS stayed 0
       because the map was not yet planned at its DEADLINE.
     - serious
     - A run that starts while pk_plan counts a waiting cutoff, or with a
       cutoff in the cycle of ``run_start``, gets an empty window list from
       pk_plan and leaves the one on offer for the newer cutoff's run. The
       specification says that a cutoff during a drain is kept and does
       not replace the draining one (Frame timeline). pk_rpt is unchanged.
     - cutoff_drain (long list, both builds, four passes at CUTOFF 1 and
       three at CUTOFF 0 with B inside the drain of A or during its run),
       unit_plan (the runs that see a later cutoff between ``run_cutoff``
       and ``run_start`` take no window list, and the next run takes the
       one on offer)
   * - V22
     - pk_range takes the decision of a cutoff three cycles after it. A slip
       in those cycles discarded the frame planned from that cutoff but did
       not cancel the window decided for it, so the window waited for a
       burst that no map granted. The ONU's ranging failed or retried, with
       the attempt counted, and a discovery window was placed for nothing.
     - serious
     - pk_range_win records a slip that comes after a cutoff and up to its
       decision. The window is then decided and dropped in the same cycle,
       as a cancel, and pk_plan gets an empty beat for it. A slip in the
       cycle of the cutoff still counts for the time before it.
     - range_slip (long list, both builds, strobes 0 to 3 cycles after the
       cutoff), unit_range (window phase: a slip 1, 2 and 3 cycles after a
       cutoff on three ranging windows, each ranged at the next cutoff, and
       one on a discovery window, which is not decided again)
   * - V23
     - The frame ring of pk_map sat on 64 register files of 128 x 64 behind
       32-way read multiplexers, which needed a 314 um die, and its detailed
       routing did not fit in the memory of our machines.
     - minor
     - Each ring slot of each ring is one one-port fakeram7_256x256, eight in
       all, with four records or two bursts to a row. Rows are gathered in
       registers and written whole once, the partial row with
       ``map_close``. The serializer streams from two row buffers, a row
       write wins the macro over a pk_stat read, and a flush drops a row read
       in flight.
     - unit_map (partial last rows, statistics reads held by a row write,
       a flush with a row read in flight, two maps at one beat a cycle), the
       pk_map checker (one access a cycle per macro in ``a_rec_one_port`` and
       ``a_burst_one_port``, no read of a row not yet written in
       ``a_rd_written``, no row write to a closed slot in
       ``a_row_write_open``), mutant rows M13, M79 and M80 of unit_map,
       killed in ``make mutants`` of the release RTL,
       map_deadline (long list), ``make pnr UNIT=pk_map`` (Implementation
       notes)
   * - V24
     - pk_brx skips frame T once frame T - 1 begins without a map of T in
       the ring, but pk_map still sent a map opened after that as long as
       its abort point had not passed. Such a map reached the framer and
       none of its strobes fired (map g + 4 of cutoff_drain, V21).
     - serious
     - pk_map opens the map of frame T live only while the frame number is
       T - 2 (or T - 3) and dead otherwise, from the same frame count that
       pk_brx uses in the same cycle. A dead map is sent as its header and
       an aborted trailer and counts in MAP_ABORT.
     - unit_map_late (map_late_open: a map opened in the last cycle of frame
       T - 2 is live and one opened in frame T - 1 is dead), the pk_brx_queue
       checker in every top-level test (each strobe queue reads every burst
       of a map delivered unaborted, ``a_delivered_not_passed``,
       ``a_delivered_not_skipped`` and ``a_delivered_read``)
   * - V25
     - DEADLINE_MISS counted a map only if pk_plan had opened it by DEADLINE,
       so a frame whose map opened later, or never, was not counted.
     - minor
     - Every frame whose map has not been delivered by its DEADLINE counts,
       opened or not. Frames 0 and 1 after reset and frames whose planning
       frame a realign ends before DEADLINE are not checked.
     - unit_map_late (map_late_deadline: maps opened after DEADLINE, held at
       the framer and taken in or just before the DEADLINE cycle;
       map_late_none: no map opened), unit_map (every DEADLINE event
       against the undelivered frames)
   * - V26
     - A ring slot was freed only in frame cycle 0 of the frame two after its
       own. A frame entered by a realign has no frame cycle 0, a slip's dead
       marking overrode the free in the slip cycle, and a map still queued at
       that frame start was never freed after it was sent. The slot kept its
       3-bit tag, and pk_brx took it for the frame eight later and fired none
       of its strobes. Three strobes out of place 400 cycles apart lost every
       strobe of a later frame, and two in consecutive cycles at CUTOFF 1
       also overflowed the monitor list. A burst of slips while a map waited
       at the framer took the frame number five or more past the queued maps,
       whose tags then stood for frames that pk_brx sought next.
     - serious
     - In every cycle pk_map frees each slot that is out of the send queue
       and whose frame, compared in full, is two or more behind the frame
       number, after the slip marking. From two frames behind a slot shows as
       empty to pk_brx, also while its map is still queued.
     - slip_burst (three realigns, a slip at a frame step, a map held at the
       framer across the frame start that frees it, six slips while a map is
       held, each followed past the tag wrap), range_slip_twice (long list,
       both builds), unit_map_late (map_late_free, map_late_far), the pk_map
       checker (``a_slot_freed``, ``a_slot_hidden``)
   * - V27
     - A read of a shadow table through the table window during a commit
       check took the grant and the read data of the check's own reads on
       the shared shadow port, so it answered OKAY with another entry (zeros
       in the first 1,700 or so cycles of the check).
     - medium
     - The window asks for the shadow port only while the check is idle,
       advances on its own grant, and takes the data in the cycle its own
       read returns, so a check read still in flight is never taken.
     - commit_window_read (CI list, both builds), the pk_csr checker
   * - V28
     - At a swap that changed the EqD of queued ONUs, an update at the head
       of the output buffer or in the fetch pipeline left the queue as
       unwanted and was pushed again at the back when the swap scan reached
       its ONU, so it went out after every other queued update.
     - medium
     - The swap holds each changed ONU's entry in place, in the queue, the
       fetch and the output buffers, until the scan has read its new table
       entry. A new PRESET is then carried into the held entry, and a MODE
       of 0 or 1 withdraws it.
     - swap_update_order (long list, both builds), unit_range, the pk_range
       checker (``a_replaced_head_stays``, ``a_replaced_fetch_stays``)
   * - V29
     - ``s_axil_aresetn`` cleared the write bit of the crossing payload,
       which the ``clk`` side samples at the take, up to 5.6 ns after the
       request. A write whose take came after the reset edge ran as a read
       of its address (a write to DISC_LOG popped an entry, one to TIME_FRAME
       took a snapshot), and a take in the setup and hold window of that edge
       could sample a changing bit.
     - medium
     - No payload register of the crossing is reset. The write bit loads with
       the address and data at the start of each access.
     - reset_axi_write (CI list, both builds)
   * - V30
     - pk_map wrote the end of a map after the slip marking of the same
       cycle, so a map whose trailer the framer took in the cycle of a slip
       was marked delivered, and pk_range retired its EqD updates instead of
       queuing them again.
     - minor
     - A trailer taken in the cycle of a slip ends its map as not sent.
     - unit_map_late (map_late_slip_end, with a trailer one cycle before a
       slip as the delivered case)
   * - V31
     - The cutoff hold of a swap ended at the next frame start. A realign soon
       after a swap at a small CUTOFF gave the realigned frame its cutoff
       while pk_range still scanned the changed ONUs, so the map opened with a
       held update at the head of the EqD queue and carried no EqD record. The
       held update and every update behind it went out a map late.
     - medium
     - pk_tbase holds the cutoff until 2,048 cycles after the start of the
       swap frame, counted in cycles across a realign, and in any frame while
       ``range_swap_busy`` from pk_range shows that the scan has not yet read
       the new entry of every changed ONU.
     - unit_tbase (segment 6: a realign about 200 cycles after a swap at
       CUTOFF 1, a swap frame entered by a realign, and realigns with
       ``range_swap_busy`` high past the hold), unit_range (``range_swap_busy`` at
       its port in every cycle), the top-level testbench in every RTL
       simulation (no cutoff while a changed ONU is held, no scan past the
       swap hold), swap_realign_eqd (slips 60 to 200 cycles into the swap
       frame, both builds), ``make pnr UNIT=pk_tbase`` and
       ``make pnr UNIT=pk_range`` (both meet timing at WC and BC with 0 DRC)
   * - V32
     - A realign can bring a swap while the run of an earlier cutoff is in
       progress or while a cutoff is kept. pk_dba then read the new SLA and ONU
       tables, POLL, STALE_FRAMES and profiles from the swap on, and a cutoff
       kept during a run replaced the grant-enable vector that the run read.
       The slip discards the map of such a run, but the estimates, credits,
       history and rotation it left differed from the model. After a commit
       that took all 64 ONUs out of service, allocation 12 kept an estimate 191
       words too high and the map of frame 19 gave ONU 0 a burst 125 words
       short. After a commit of new rates the map of frame 18 began with ONU 36
       instead of ONU 37.
     - minor
     - pk_rpt takes the grant-enable vector and the active bank at each
       cutoff, keeps both with a kept cutoff, and gives them to the run
       (``run_grant_en``, ``run_bank``). pk_dba reads the tables of that
       bank, through the shadow port after a swap, and pk_csr_config gives
       the run the POLL, STALE_FRAMES, profiles and OVH_MAX of that bank.
       Copy-back, and with it the commit, waits while ``bank_hold`` shows a
       run or kept cutoff on the old bank. A run recorded after a swap that
       plans from the old bank counts as a run before the swap in the
       history rule.
     - run_enable_swap (long list, full build: a commit that takes every ONU
       out of service swaps during a run, the estimate read back through the
       table window and every later map against the model), run_tables_swap
       (long list, full build: commits of new rates, and of a profile
       overhead and POLL, each swapped during a run),
       run_kept_swap (long list, full build: a swap while a cutoff is kept),
       unit_rpt (``run_grant_en``, ``run_bank`` and ``bank_hold`` against
       the bench's model with the bank flipped in a drain, during a run, with
       a cutoff kept and while idle), unit_csr (DBA reads of the old bank
       while ``bank_hold`` is high, copy-back and CTRL.COMMIT held until it
       falls, the ``run_*`` values before and after)
   * - V33
     - ``irq`` went unknown 1,236 ``s_axil_aclk`` cycles after reset in
       ``make xcheck-gate``. The sum registers of pk_csr_check_budget had no
       reset, and synthesis shares one adder between the ``sum_step[1]``
       load and the ``sum_step[3]`` add. The gate model of its term
       ``(a | m) & ~(m & s)`` gives X for an unknown m with a = 0 and s = 1,
       where the RTL gives 0, so bit 31 of ``sum_a_reg`` loaded X. The
       admission result, the REFUSED event, FLAGS bit 4 and the interrupt
       followed it. The same reading found the send queue of pk_map unreset,
       while the head slot read from it is compared every cycle, so the
       serializer's idle decision of a netlist could go unknown at the first
       maps.
     - minor
     - Every register of pk_csr_check_budget is cleared at reset and at the
       start of each check, and the send queue of pk_map at reset.
     - ``make xcheck-gate`` (pk_csr only, because the check reaches no map)


Budgets checked by the review
-----------------------------

The review recomputed the cutoff-to-deadline budget (about 4,450 cycles, map
complete near cycle 54,500), the 64-bit CRC and notice loops, the ONU context
width, the SLA entry width, the frame ring depth and the report FIFO depth, and
found them to hold. The README gives the measured completion cycle of the
map for 1,024 backlogged allocations (map_deadline).
