  localparam int ENABLE_ONUS = 64;
  localparam int ENABLE_ALLOCS = 16;
  localparam int ENABLE_HOLD = 2048;  // cycles of the swap hold
  localparam int ENABLE_DEADLINE = 8048;
  localparam int ENABLE_SHIFT = 1000;  // bits added to every PRESET by the second commit
  localparam int ENABLE_NAMED = 12;  // read back in every pass
  localparam int ENABLE_PASSES = 3;

  // The second swap comes at S = 24 after a slip late enough to find map S + 1 already opened.
  // At S = 16 that map would carry the last updates of the first swap, which the block queues
  // again after the swap's own updates and the model before them, an order the specification
  // leaves open.
  int enable_swap[ENABLE_PASSES] = '{16, 24, 24};
  int enable_cutoff[ENABLE_PASSES] = '{0, 1, 0};
  int enable_delay[ENABLE_PASSES] = '{20, 150, 400};  // slip cycles after the cutoff of frame S - 1
  int enable_done = 0;
  int enable_failed = 0;

  // READY AND MAP HEADERS AT THE PORTS
  bit enable_watch = 1'b0;
  bit enable_ready = 1'b1;
  longint enable_ready_fall[$];
  longint enable_header[int];  // cycle of each map header, by frame

  always @(negedge clk)
    if (enable_watch) begin
      if (enable_ready && !s_ntc_tready) enable_ready_fall.push_back(cycle);
      enable_ready = s_ntc_tready;
    end

  always @(posedge clk)
    if (enable_watch && !rst && m_map_tvalid && m_map_tready && m_map_tdata[63:60] == RT_HEADER)
      enable_header[m_map_tdata[31:0]] = cycle;

  // Words of allocation a in a map that the model planned.
  function automatic int enable_planned(pk_ref_pkg::ref_map m, int a);
    int words = 0;
    foreach (m.beats[i])
      if (m.beats[i][63:60] == RT_GRANT && m.beats[i][49:40] == a) words += m.beats[i][16:0];
    return words;
  endfunction

  // The allocation of the last grant record, which pass 3 reached last.
  function automatic int enable_last_granted(pk_ref_pkg::ref_map m);
    int a = -1;
    foreach (m.beats[i]) if (m.beats[i][63:60] == RT_GRANT) a = m.beats[i][49:40];
    return a;
  endfunction

  function automatic string enable_map(int t);
    int slot = t % sink.RING;
    if (sink.map_frame[slot] != t) return "none";
    if (sink.map_aborted[slot]) return $sformatf("aborted, %0d records", sink.map_records[slot]);
    return $sformatf("%0d grants", sink.map_ngrant[slot]);
  endfunction

  function automatic longint enable_header_at(int t, longint from);
    return enable_header.exists(t) ? enable_header[t] - from : -1;
  endfunction

  task automatic enable_pass(int pass);
    int swap = enable_swap[pass];
    int cutoff = enable_cutoff[pass];
    int delay = enable_delay[pass];
    int run = swap - 1;  // frame whose run the swap meets
    int dropped = swap + 1;  // map of that run
    int kept = swap + 2;  // map of the kept cutoff
    int errors = err_count;
    int mismatches = sb.errors;
    int first_swap;
    int served = 0;
    int want_served = (8 * (swap - 9) < ENABLE_ONUS) ? 8 * (swap - 9) : ENABLE_ONUS;
    int reported = 0;
    int checked = 0;
    int granted = 0;
    int surplus = 0;
    int later = 0;
    int polls = 0;
    int last;
    int occupancy[int];
    int checks[$];
    bit [31:0] value;
    bit [31:0] status;
    bit [127:0] entry;
    bit [127:0] want;
    bit idle_in_hold = 1'b0;
    bit busy_after_hold = 1'b0;
    bit model_seen = 1'b0;
    bit late;
    bit aborted_sent;
    longint start;
    longint s;
    longint hold;
    longint idle = -1;
    longint falls[$];
    pk_ref_pkg::ref_map planned;
    string where = $sformatf("swap %0d, CUTOFF %0d, slip %0d cycles after the cutoff:", swap, cutoff, delay);

    start_up();
    for (int k = 0; k < sink.RING; k++) sink.map_frame[k] = -1;
    enable_header.delete();
    enable_ready_fall.delete();
    enable_ready = 1'b1;
    enable_watch = 1'b1;
    pop.reports_on = 1'b0;
    reg_write(REG_MISS_LIMIT, 0);
    global_write(REG_CUTOFF, cutoff);
    global_write(REG_DEADLINE, ENABLE_DEADLINE);
    global_write(REG_POLL, 0);

    // POPULATION
    pop.place_onus(sh_teq);
    onus_preset(0, ENABLE_ONUS, ENABLE_ALLOCS, 0);
    for (int a = 0; a < ENABLE_ONUS * ENABLE_ALLOCS; a++) begin
      int assured = (a % 4 == 0) ? 64 * (pop.rnd() % 5) : 0;
      sla_set(a, 0, assured, 400, 1 + pop.rnd() % 50, a / ENABLE_ALLOCS);
    end
    for (int o = 0; o < ENABLE_ONUS; o++) pop.silent[o] = 1'b1;
    commit(1'b1, 0, -1, first_swap);
    if (first_swap != 8) abort_test($sformatf("%s first commit swapped in frame %0d, expected 8", where, first_swap));

    // NEW PRESET FOR EVERY ONU
    wait_frame(swap - 8);
    for (int o = 0; o < ENABLE_ONUS; o++) begin
      onu_t e = sh_onu[o];
      e.preset += ENABLE_SHIFT;
      onu_write(o, e);
    end
    commit_start();
    if (tb_frame > swap - 7 || commit_sf != swap)
      abort_test($sformatf("%s second commit written in frame %0d for the swap of frame %0d", where, tb_frame,
                           commit_sf));

    // REPORTS
    // Maps 10 on carry the first swap's updates, eight a map, and the last map delivered by
    // now is map S.
    wait_frame_cycle(swap - 2, 30000);
    for (int o = 0; o < ENABLE_ONUS; o++) if (sb.model.onu_state[o] == OST_SERVICE) served++;
    for (int o = 0; o < want_served; o++)
      for (int a = ENABLE_ALLOCS * o; a < ENABLE_ALLOCS * (o + 1); a++) begin
        occupancy[a] = (1 << 20) + 37 * a;
        rpt.push(pop.report_beat(a, o, tb_frame, occupancy[a]));
        reported++;
      end
    if (served != want_served || sb.model.onu_state[want_served - 1] != OST_SERVICE)
      fail($sformatf("%s %0d ONUs in service in frame %0d, expected ONUs 0 to %0d", where, served, swap - 2,
                     want_served - 1));
    while (rpt.level != 0 || s_rpt_tvalid) @(posedge clk);
    if (tb_frame != swap - 2) fail($sformatf("%s reports of frame %0d taken only by frame %0d", where, swap - 2, tb_frame));

    // The check has passed, and the swap waits for frame S.
    flags_read(value);
    if (value[FL_REFUSED] || value[FL_SWAPPED])
      fail($sformatf("%s second commit REFUSED %0d SWAPPED %0d before its frame", where, value[FL_REFUSED],
                     value[FL_SWAPPED]));
    reg_read(REG_CTRL, value);
    if (!value[0]) fail($sformatf("%s CTRL.COMMIT reads 0 before frame %0d", where, swap));
    epoch_push(swap);

    // SLIP INTO THE SWAP FRAME
    // The model plans map S + 1 at the cutoff, and that plan is kept for the estimates.
    wait_frame(run);
    start = frame_start(run);
    s = start + cutoff + delay;
    hold = s + ENABLE_HOLD;
    sink.discarded_through = dropped;
    slip_realign(s);
    while (cycle < start + cutoff + 2) @(posedge clk);
    planned = null;
    foreach (sb.model.maps[i]) if (sb.model.maps[i].frame == dropped) planned = sb.model.maps[i];
    if (planned == null) abort_test($sformatf("%s model has no plan of map %0d after the cutoff", where, dropped));
    while (cycle < s + 2) @(posedge clk);
    brx.clear();
    sink.last_frame = -1;
    for (int o = 0; o < ENABLE_ONUS; o++) onu_delay(o, sh_onu[o].preset);
    if (tb_frame != swap) fail($sformatf("%s frame %0d after the slip, expected %0d", where, tb_frame, swap));

    // RUN IN PROGRESS AT THE SWAP
    // STATUS must show the new bank with the DBA busy, and stay busy through the hold, which
    // ends with the kept cutoff. A read that starts after the hold and still finds the DBA busy
    // shows that the run went on past that cutoff.
    reg_read(REG_STATUS, status);
    if (status[3] == commit_status[3] || !status[4] || status[0])
      fail($sformatf("%s STATUS 0x%02h %0d cycles after the slip, expected the new bank, DBA busy and no lock", where,
                     status[7:0], cycle - s));
    do begin
      longint issued = cycle;
      if (issued > hold + 2 && !model_seen) begin
        model_seen = 1'b1;
        if (!sb.model.kept || sb.model.kept_frame != swap)
          fail($sformatf("%s model did not keep the cutoff of frame %0d", where, swap));
      end
      reg_read(REG_STATUS, value);
      polls++;
      if (!value[4] && idle < 0) idle = issued;
      if (!value[4] && issued < hold) idle_in_hold = 1'b1;
      if (value[4] && issued > hold) busy_after_hold = 1'b1;
    end while (value[4] && cycle < s + 12000);
    if (idle_in_hold || !busy_after_hold)
      fail($sformatf("%s DBA idle from %0d cycles after the slip, the hold ends at %0d", where, idle - s, ENABLE_HOLD));
    if (idle < 0) fail($sformatf("%s DBA still busy 12,000 cycles after the slip", where));

    // CUTOFFS SEEN AS THE READ-OUT
    // s_ntc_tready falls at the cutoff of frame S - 1 and at the kept cutoff, and nowhere between.
    falls = enable_ready_fall.find(c) with (c >= start - 8 && c <= hold + 1000);
    if (falls.size() != 2 || falls[0] != start + cutoff || falls[1] != hold)
      fail($sformatf("%s s_ntc_tready fell %0d times, first at %0d and last at %0d cycles from frame %0d's start, expected at %0d and %0d",
                     where, falls.size(), falls.size() > 0 ? falls[0] - start : -1,
                     falls.size() > 0 ? falls[falls.size() - 1] - start : -1, run, cutoff, hold - start));

    // MAPS OF THE DISCARDED RUN AND OF THE KEPT CUTOFF
    // Map S + 1 may come only as a header and an aborted trailer. Map S + 2 follows the end of
    // the run, holds no grant because no ONU was in service at its cutoff, and counts in
    // DEADLINE_MISS exactly when its trailer comes at or after the DEADLINE cycle of frame S.
    while (sink.last_frame < kept && cycle < s + 20000) @(posedge clk);
    aborted_sent = sink.map_frame[dropped % sink.RING] == dropped;
    if (swap == 16 && aborted_sent)
      fail($sformatf("%s map %0d opened before the slip, so its EqD records meet the swap's", where, dropped));
    if (aborted_sent && (!sink.map_aborted[dropped % sink.RING] || sink.map_records[dropped % sink.RING] != 0))
      fail($sformatf("%s map %0d of the discarded run sent as %s", where, dropped, enable_map(dropped)));
    if (sink.last_frame != kept || sink.map_aborted[kept % sink.RING])
      fail($sformatf("%s map %0d of the kept cutoff not delivered whole (%s)", where, kept, enable_map(kept)));
    else if (sink.map_ngrant[kept % sink.RING] != 0 || sink.map_neqd[kept % sink.RING] != 8)
      fail($sformatf("%s map %0d holds %0d grants and %0d EqD records, expected none and 8", where, kept,
                     sink.map_ngrant[kept % sink.RING], sink.map_neqd[kept % sink.RING]));
    if (!enable_header.exists(kept) || enable_header[kept] <= hold)
      fail($sformatf("%s map %0d header %0d cycles after the slip, before its cutoff at %0d", where, kept,
                     enable_header_at(kept, s), ENABLE_HOLD));
    late = sink.map_done_cycle[kept % sink.RING] >= s + ENABLE_DEADLINE;

    // ESTIMATES LEFT BY THE RUN
    // No run visits an allocation between the run of frame S - 1 and the cutoff of frame S + 1,
    // so each reads its report less its grant in map S + 1 as the model planned it.
    wait_frame_cycle(swap, 30000);
    last = enable_last_granted(planned);
    checks.push_back(ENABLE_NAMED);
    if (last >= 0) checks.push_back(last);
    for (int o = 0; o < want_served; o++) checks.push_back(ENABLE_ALLOCS * o + o % ENABLE_ALLOCS);
    foreach (checks[i]) begin
      int a = checks[i];
      int words = enable_planned(planned, a);
      table_read(TBL_ACTX, a, entry);
      want = sb.model.ref_alloc_ctx(a);
      checked++;
      if (words > 0) granted++;
      if (words > sh_sla[a].assured / 64) surplus++;
      if (entry[23:0] != occupancy[a] - words)
        fail($sformatf("%s allocation %0d estimate %0d, expected its report %0d less its grant %0d in map %0d", where,
                       a, entry[23:0], occupancy[a], words, dropped));
      if (entry[115:0] != want[115:0])
        fail($sformatf("%s allocation %0d context estimate %0d history 0x%015h, model estimate %0d history 0x%015h", where,
                       a, entry[23:0], entry[115:56], want[23:0], want[115:56]));
    end
    if (tb_frame != swap) fail($sformatf("%s estimates read only by frame %0d", where, tb_frame));
    if (last < 0 || granted < 2 || surplus < 1)
      fail($sformatf("%s %0d of %0d allocations read had a grant in map %0d and %0d a surplus, expected some of each",
                     where, granted, checked, dropped, surplus));
    reg_read(REG_CTRL, value);
    if (value[0]) fail($sformatf("%s CTRL.COMMIT still 1 in frame %0d", where, swap));
    flag_expect(FL_SWAPPED, 1'b1, "SWAPPED");

    // LATER MAPS
    // The scoreboard compares every map with the model. Maps S + 3 to S + 6 must be whole, and
    // the ONUs back in service must be granted on the estimates that the run left.
    wait_frame_cycle(swap + 4, 20000);
    for (int t = swap + 3; t <= swap + 6; t++) begin
      int slot = t % sink.RING;
      if (sink.map_frame[slot] != t || sink.map_aborted[slot]) begin
        fail($sformatf("%s map %0d not delivered whole (%s)", where, t, enable_map(t)));
        continue;
      end
      for (int g = 0; g < sink.map_ngrant[slot]; g++) if (occupancy.exists(sink.grant_alloc[slot][g])) later++;
    end
    if (later == 0) fail($sformatf("%s maps %0d to %0d grant no reported allocation", where, swap + 3, swap + 6));

    // COUNTERS
    counter_expect(CNT_SLIP, 1, $sformatf("SLIP, %s", where));
    counter_expect(CNT_MAP_ABORT, aborted_sent, $sformatf("MAP_ABORT, %s", where));
    counter_expect(CNT_DEADLINE_MISS, late, $sformatf("DEADLINE_MISS, %s", where));
    counter_expect(CNT_MISSING_STROBE, 0, $sformatf("MISSING_STROBE, %s", where));
    counter_expect(CNT_RPT_ACCEPTED, reported, $sformatf("RPT_ACCEPTED, %s", where));
    counter_expect(CNT_RPT_DROP_INACTIVE, 0, $sformatf("RPT_DROP_INACTIVE, %s", where));
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    if (err_count != errors) enable_failed++;
    enable_done++;

    $display("%4d  %4d  %6d  %5d  %8d  %5d  %8d  %-18s  %8d  %9d  %5d  %5d  %5d  %7d  %5d  %s", pass, swap, cutoff, delay,
             reported, polls, idle - s, enable_map(dropped), enable_header_at(dropped, s), enable_header_at(kept, s),
             sink.map_done_cycle[kept % sink.RING] - s, enable_planned(planned, ENABLE_NAMED), checked, granted, later,
             (err_count == errors) ? "pass" : $sformatf("%0d errors", err_count - errors));
  endtask

  // A swap that takes every ONU out of service comes while a backlogged run is still in
  // progress. The first commit swaps at frame 8, and a second gives every ONU a new PRESET and
  // waits for superframe start S. The ONUs in service report about 2^20 words in frame S - 2, and
  // a slip soon after the cutoff of frame S - 1 enters frame S, so the banks swap during that
  // run and the cutoff at the end of the swap hold is kept until it ends. The run must plan to
  // its end on the grant-enable vector and tables of its own cutoff, and the kept run on its own
  // empty vector.
  task automatic test_run_enable_swap();
    // A run lasts from 2,000 to 6,000 cycles in the model, so the cutoff at the end of the
    // hold is kept there as well.
    sb.model.run_min = 2000;
    sb.model.run_max = 6000;
    $display("Cycles are counted from the slip, -1 for a header never seen. STATUS reads the DBA idle from the given");
    $display("cycle. a12 is the grant of allocation 12 in map S + 1 as the model planned it, against which the");
    $display("allocations read are checked, and later counts the grants of reported allocations in maps S + 3 to S + 6.");
    $display("%4s  %4s  %6s  %5s  %8s  %5s  %8s  %-18s  %8s  %9s  %5s  %5s  %5s  %7s  %5s  %s", "pass", "S", "CUTOFF",
             "slip", "reports", "polls", "DBA idle", "map S + 1", "header", "map S + 2", "ends", "a12", "read", "granted",
             "later", "result");
    for (int pass = 0; pass < ENABLE_PASSES; pass++) enable_pass(pass);
    if (enable_done != ENABLE_PASSES) fail($sformatf("%0d of %0d passes ran", enable_done, ENABLE_PASSES));
    if (enable_failed != 0) fail($sformatf("%0d of %0d passes failed", enable_failed, ENABLE_PASSES));
    note($sformatf("%0d maps seen, %0d records checked by the scoreboard", sink.maps_seen, sb.records_checked));
  endtask
