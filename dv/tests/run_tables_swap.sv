  // A second commit swaps in frame 16, which a realign enters while the backlogged run of
  // frame 15 is still in pass 1. That run must plan to its end from the bank and the
  // grant-enable vector of its own cutoff, and the cutoff of the swap frame, at the end of the
  // swap hold, must wait for it. The map of frame 17 is discarded, but the state the run leaves
  // decides every later map. Pass 0 changes ASSURED, MAXR and WEIGHT of every SLA entry and
  // keeps every block, so the history stays live. Pass 1 changes the GUARD of profile 0, which
  // every ONU uses, and turns polling on with POLL_WORDS above MAXR.
  localparam int RTS_PASSES = 2;
  localparam int RTS_ONUS = 64;
  localparam int RTS_ALLOCS = 16;
  localparam int RTS_MAXR = 400;
  localparam int RTS_OCC = 1 << 20;  // words reported by every allocation in service
  localparam int RTS_REPORT_AT = 30000;  // frame cycle of the reports, two frames before the swap
  localparam int RTS_PROBE = 64;  // cycles from the realign to the probe report
  localparam int RTS_GUARD = 56;
  localparam bit [31:0] RTS_POLL = {16'd1000, 8'd32, 8'd2};  // POLL_WORDS, POLL_LIMIT, POLL_PERIOD
  int rts_cutoff[RTS_PASSES] = '{1, 0};
  int rts_delay[RTS_PASSES] = '{40, 300};  // realign, cycles after the cutoff of frame 15
  int rts_passes = 0;
  int rts_failed = 0;

  // MAP HEADERS AND THE MODEL'S MAP
  bit rts_watch = 1'b0;
  longint rts_header[int];  // cycle of each header on the port, by frame
  int rts_target = -1;
  bit rts_planned;
  int rts_model_onu;  // ONU of the first burst of the model's map of rts_target

  always @(posedge clk)
    if (rts_watch && !rst && m_map_tvalid && m_map_tready && m_map_tdata[63:60] == RT_HEADER)
      rts_header[m_map_tdata[31:0]] = cycle;

  function automatic int rts_first_burst(pk_ref_pkg::ref_map m);
    foreach (m.beats[k]) if (m.beats[k][63:60] == RT_BURST) return m.beats[k][59:52];
    return -1;
  endfunction

  // The model holds a map from its run until it is delivered.
  always @(posedge clk)
    if (rts_target >= 0 && !rts_planned)
      foreach (sb.model.maps[i])
        if (sb.model.maps[i].frame == rts_target) begin
          rts_planned = 1'b1;
          rts_model_onu = rts_first_burst(sb.model.maps[i]);
        end

  // Overhead of burst b of map t, from its length and its grants.
  function automatic int rts_overhead(int t, int b);
    int slot = t % sink.RING;
    int words = 0;
    for (int i = 0; i < sink.burst_count[slot][b]; i++)
      words += sink.grant_len[slot][sink.burst_first[slot][b] + i];
    return sink.burst_len[slot][b] - words;
  endfunction

  function automatic int rts_longest(int t);
    int slot = t % sink.RING;
    int longest = 0;
    for (int g = 0; g < sink.map_ngrant[slot]; g++)
      if (sink.grant_len[slot][g] > longest) longest = sink.grant_len[slot][g];
    return longest;
  endfunction

  // SECOND COMMIT
  task automatic rts_change(int pass);
    if (pass == 0) begin
      for (int a = 0; a < RTS_ONUS * RTS_ALLOCS; a++) begin
        sla_t e = sh_sla[a];
        e.assured = (a % 4 == 1) ? 64 * (1 + pop.rnd() % 4) : 0;
        e.maxr = 250 + pop.rnd() % 300;
        if (e.maxr == RTS_MAXR) e.maxr++;
        e.weight = 51 - e.weight;
        sla_write(a, e);
      end
    end else begin
      profile_t p = sh_prof[0];
      p.guard = RTS_GUARD;
      profile_write(0, p);
      global_write(REG_POLL, RTS_POLL);
    end
  endtask

  task automatic rts_pass(int pass);
    int cutoff = rts_cutoff[pass];
    int delay = rts_delay[pass];
    int errors = err_count;
    int mismatches = sb.errors;
    int first_swap;
    int swap;
    int reports = 0;
    int in_service = 0;
    int rotation;
    int first_onu = -1;
    int slot;
    longint cuts;
    longint cut;
    longint s;
    longint hold;
    longint busy_at = -1;
    longint applied = -1;
    bit [31:0] value;
    bit [127:0] entry;
    bit [127:0] want;
    string where = $sformatf("pass %0d, CUTOFF %0d, realign %0d cycles after the cutoff:", pass, cutoff, delay);

    start_up();
    for (int k = 0; k < sink.RING; k++) sink.map_frame[k] = -1;
    rts_header.delete();
    rts_watch = 1'b1;
    rts_target = -1;
    pop.reports_on = 1'b0;
    reg_write(REG_MISS_LIMIT, 0);
    global_write(REG_CUTOFF, cutoff);
    global_write(REG_DEADLINE, 20000);
    global_write(REG_POLL, 0);

    // 64 SILENT ONUS, 1,024 ALLOCATIONS
    pop.place_onus(sh_teq);
    onus_preset(0, RTS_ONUS, RTS_ALLOCS, 0);
    for (int a = 0; a < RTS_ONUS * RTS_ALLOCS; a++)
      sla_set(a, 0, (a % 4 == 0) ? 64 * (pop.rnd() % 5) : 0, RTS_MAXR, 1 + pop.rnd() % 50, a / RTS_ALLOCS);
    for (int o = 0; o < RTS_ONUS; o++) pop.silent[o] = 1'b1;
    commit(1'b1, 0, -1, first_swap);
    if (first_swap != 8) abort_test($sformatf("%s first commit swapped in frame %0d, expected 8", where, first_swap));

    rts_change(pass);
    commit_start();
    swap = commit_sf;
    if (swap != 16) abort_test($sformatf("%s second commit waits for frame %0d, expected 16", where, swap));

    // CHECK PASSED, SWAP PENDING
    wait_frame_cycle(swap - 2, 1000);
    flags_read(value);
    if (value[FL_REFUSED]) begin
      reg_read(REG_REFUSE, value);
      abort_test($sformatf("%s second commit refused, reason %0d index %0d", where, value[3:0], value[25:16]));
    end
    if (value[FL_SWAPPED]) fail($sformatf("%s SWAPPED set before frame %0d", where, swap));
    reg_read(REG_CTRL, value);
    if (!value[0]) fail($sformatf("%s CTRL.COMMIT reads 0 before frame %0d", where, swap));
    epoch_push(swap);

    // ONE LARGE REPORT FROM EVERY ALLOCATION IN SERVICE
    wait_frame_cycle(swap - 2, RTS_REPORT_AT);
    for (int o = 0; o < RTS_ONUS; o++) begin
      if (sb.model.onu_state[o] != pk_ref_pkg::REF_OST_SERVICE) continue;
      in_service++;
      for (int a = RTS_ALLOCS * o; a < RTS_ALLOCS * (o + 1); a++) begin
        rpt.push(pop.report_beat(a, o, tb_frame, RTS_OCC + 37 * a));
        reports++;
      end
    end
    while (rpt.level != 0 || s_rpt_tvalid) @(posedge clk);
    if (tb_frame != swap - 2) fail($sformatf("%s reports still on the port in frame %0d", where, tb_frame));
    if (sb.model.count.rpt_accepted != reports)
      fail($sformatf("%s model took %0d of %0d reports", where, sb.model.count.rpt_accepted, reports));
    cuts = sb.model.count.dba_cut;

    // REALIGN INTO THE SWAP FRAME
    // A report to allocation 4,095 is dropped by range when it is applied, with no other
    // effect. It is accepted early in the swap frame, so it waits only while a run is busy.
    wait_frame(swap - 1);
    cut = frame_start(swap - 1) + cutoff;
    s = cut + delay;
    hold = s + pk_ref_pkg::REF_SWAP_HOLD;
    sink.discarded_through = swap + 1;
    realign_at(s);
    rpt.directed_add(pop.report_beat(4095, 0, swap, 0), s + RTS_PROBE);
    wait_cycles(s + 2 - cycle);
    brx.clear();
    sink.last_frame = -1;
    rotation = sb.model.ref_start_onu();
    rts_target = swap + 2;
    rts_planned = 1'b0;
    if (sb.model.count.dba_cut != cuts + 1)
      fail($sformatf("%s the model's run of frame %0d made no cut", where, swap - 1));
    if (tb_frame != swap || sb.model.hold_end != hold)
      fail($sformatf("%s frame %0d with the hold to cycle %0d after the realign, expected frame %0d and cycle %0d",
                     where, tb_frame, sb.model.hold_end, swap, hold));

    // RUN OF FRAME 15 BUSY AT THE SWAP
    // The first STATUS read that shows the new bank and ends before the swap frame's cutoff
    // can see only the run of frame 15.
    do reg_read(REG_STATUS, value); while (value[3] == commit_status[3] && cycle < hold - 100);
    busy_at = cycle;
    if (value[3] == commit_status[3]) fail($sformatf("%s STATUS.BANK unchanged up to cycle %0d of the swap frame", where, cycle - s));
    else if (busy_at >= hold) fail($sformatf("%s STATUS read with the new bank ended after the swap frame's cutoff", where));
    else if (!value[4]) fail($sformatf("%s STATUS reads 0x%08h with the new bank in cycle %0d of the swap frame, DBA not busy",
                                       where, value, cycle - s));
    rpt.directed_wait();
    if (!rpt.dir_accepted[0]) fail($sformatf("%s probe report not accepted in cycle %0d", where, s + RTS_PROBE));

    // CUTOFF OF THE SWAP FRAME KEPT
    // A counter shows an event within 8 cycles, so a read started 16 cycles after the cutoff
    // that finds the probe still waiting shows that the run of frame 15 outlasted the cutoff.
    wait_cycles(hold + 16 - cycle);
    counter_read(CNT_RPT_DROP_RANGE, value);
    if (value != 0) fail($sformatf("%s probe report applied before the swap frame's cutoff, so no run was busy there", where));
    else begin
      do counter_read(CNT_RPT_DROP_RANGE, value); while (value == 0 && cycle < hold + 10000);
      applied = cycle;
      if (value != 1) fail($sformatf("%s probe report not applied by cycle %0d of the swap frame", where, cycle - s));
    end

    // MAP OF THE KEPT CUTOFF
    slot = (swap + 2) % sink.RING;
    while (sink.last_frame < swap + 2 && tb_frame == swap) @(posedge clk);
    if (sink.map_frame[slot] != swap + 2 || sink.map_aborted[slot] || sink.map_nburst[slot] == 0)
      fail($sformatf("%s map %0d not delivered whole with bursts in frame %0d", where, swap + 2, swap));
    else begin
      first_onu = sink.burst_onu[slot][0];
      if (!rts_planned) fail($sformatf("%s the model planned no map %0d", where, swap + 2));
      else if (rts_model_onu != rotation)
        fail($sformatf("%s the model's map %0d begins with ONU %0d, its rotation start is ONU %0d", where, swap + 2,
                       rts_model_onu, rotation));
      if (first_onu != rts_model_onu)
        fail($sformatf("%s map %0d begins with ONU %0d, the model's with ONU %0d", where, swap + 2, first_onu,
                       rts_model_onu));
    end
    if (!rts_header.exists(swap + 2) || rts_header[swap+2] <= applied - 100)
      fail($sformatf("%s header of map %0d ahead of the end of the run of frame %0d", where, swap + 2, swap - 1));
    if (sink.map_frame[(swap + 1) % sink.RING] == swap + 1 &&
        !(sink.map_aborted[(swap + 1) % sink.RING] && sink.map_records[(swap + 1) % sink.RING] == 0))
      fail($sformatf("%s map %0d sent with records after the realign", where, swap + 1));

    // NEW BANK IN THE KEPT RUN
    // A grant of POLL_WORDS is above MAXR, so only a poll of the new POLL can give it.
    if (pass == 1) begin
      if (sink.map_nburst[slot] != 0 &&
          (rts_overhead(swap + 2, 0) != prof_overhead(sh_prof[0]) || rts_longest(swap + 2) < RTS_POLL[31:16]))
        fail($sformatf("%s map %0d has overhead %0d and a longest grant of %0d words, expected %0d and a poll of %0d",
                       where, swap + 2, rts_overhead(swap + 2, 0), rts_longest(swap + 2), prof_overhead(sh_prof[0]),
                       RTS_POLL[31:16]));
    end

    // ESTIMATES AND HISTORY
    // One allocation of every ONU, read back once the kept run and its reports are done.
    wait_frame_cycle(swap, 30000);
    reg_read(REG_CTRL, value);
    if (value[0]) fail($sformatf("%s CTRL.COMMIT still 1 in frame %0d", where, swap));
    flag_expect(FL_SWAPPED, 1'b1, "SWAPPED");
    for (int o = 0; o < RTS_ONUS; o++) begin
      int a = RTS_ALLOCS * o + o % RTS_ALLOCS;
      table_read(TBL_ACTX, a, entry);
      want = sb.model.ref_alloc_ctx(a);
      if (entry[115:0] != want[115:0])
        fail($sformatf("%s allocation %0d context 0x%029h, model 0x%029h", where, a, entry[115:0], want[115:0]));
    end
    if (tb_frame != swap) fail($sformatf("%s context read-back ran into frame %0d", where, tb_frame));

    // LATER MAPS
    wait_frame_cycle(swap + 4, 30000);
    for (int t = swap + 2; t <= swap + 6; t++) begin
      int k = t % sink.RING;
      if (sink.map_frame[k] != t || sink.map_aborted[k] || sink.map_ngrant[k] == 0)
        fail($sformatf("%s map %0d not delivered whole with grants", where, t));
    end

    // COUNTERS
    counter_expect(CNT_SLIP, 1, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    counter_expect(CNT_RPT_ACCEPTED, reports, "RPT_ACCEPTED");
    counter_expect(CNT_RPT_DROP_RANGE, 1, "RPT_DROP_RANGE");
    counter_expect(CNT_DBA_CUT, sb.model.count.dba_cut, "DBA_CUT");
    counter_expect(CNT_STALE, sb.model.count.stale, "STALE");
    monitor_counters_expect();
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    if (err_count != errors) rts_failed++;
    rts_passes++;
    rts_watch = 1'b0;
    rts_target = -1;

    $display("%4d  %6d  %5d  %7d  %6d  %5d  %6d  %6d  %8d  %6d  %9d", pass, cutoff, delay, reports, hold - cut,
             busy_at - cut, applied - cut, rts_header.exists(swap + 2) ? rts_header[swap+2] - cut : -1, rotation,
             first_onu, sink.map_ngrant[slot]);
  endtask

  task automatic test_run_tables_swap();
    // The model keeps a cutoff that comes within 2,000 to 6,000 cycles of the run before it.
    sb.model.run_min = 2000;
    sb.model.run_max = 6000;
    $display("Cycles are counted from the cutoff of frame 15. The run of frame 15 is busy at the STATUS read and");
    $display("ends by the probe's application. Map 18 begins with the ONU of the rotation after that run.");
    $display("%4s  %6s  %5s  %7s  %6s  %5s  %6s  %6s  %8s  %6s  %9s", "pass", "CUTOFF", "slip", "reports", "cutoff",
             "busy", "probe", "header", "rotation", "map 18", "grants 18");
    for (int pass = 0; pass < RTS_PASSES; pass++) rts_pass(pass);
    if (rts_passes != RTS_PASSES) fail($sformatf("%0d of %0d passes ran", rts_passes, RTS_PASSES));
    if (rts_failed != 0) fail($sformatf("%0d of %0d passes failed", rts_failed, RTS_PASSES));
    note($sformatf("%0d maps seen, %0d records and %0d strobes checked by the scoreboard", sink.maps_seen,
                   sb.records_checked, sb.strobes_checked));
  endtask
