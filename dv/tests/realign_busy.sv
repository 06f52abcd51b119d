  // Slips whose realigned cutoff comes close to the end of the run before it. With CUTOFF 0 or
  // 1, each realign is placed at its own offset from the cycle in which the map of the frame's
  // run is expected to end at the framer. The frame entered by the realign and the next one
  // must each get a whole map, which the scoreboard compares record by record with the model.
  // The allocations polled before the ONUs fall silent report saturated queues and are
  // backlogged. No report comes after that, so a run more than STALE_FRAMES past an
  // allocation's last report sets its estimate to 0 (Backlog estimate). The CUTOFF 0 slips come
  // before that, and from the CUTOFF 1 slips on the maps carry only polls. realign_backlog
  // turns aging off with STALE_FRAMES 0 and realigns at CUTOFF 1 against backlogged runs.
  int busy_slips = 0;
  int busy_offsets[19] = '{-1000, -700, -500, -300, -150, -60, -20, -8, -3, -1, 0, 1, 2, 3, 5, 8, 16,
                           32, 64};
  bit busy_watch = 1'b0;
  int busy_report_frame[1024];  // frame of the allocation's last accepted report, -1 before

  always @(posedge clk)
    if (busy_watch && s_rpt_tvalid && s_rpt_tready && s_rpt_tdata[11:0] < 1024)
      busy_report_frame[s_rpt_tdata[11:0]] = tb_frame;

  function automatic int busy_reported();
    int reported = 0;
    foreach (busy_report_frame[a]) if (busy_report_frame[a] >= 0) reported++;
    return reported;
  endfunction

  // Reported allocations whose estimate the run for frame n has not aged to 0.
  function automatic int busy_live(int n);
    int live = 0;
    foreach (busy_report_frame[a]) begin
      bit [15:0] age = 16'(n - busy_report_frame[a]);
      if (busy_report_frame[a] >= 0 && (sh_stale == 0 || age <= sh_stale)) live++;
    end
    return live;
  endfunction

  // Grants of map t against the ages of the estimates. With FIXED and ASSURED at 0 an
  // allocation without a live estimate can only be polled. When the run POLL_PERIOD - 1 frames
  // before that of map t found at least POLL_PERIOD x POLL_LIMIT such allocations, the runs
  // since then granted at most POLL_LIMIT of them each, so enough are due, and a run that finds
  // no live estimate grants exactly POLL_LIMIT polls of POLL_WORDS. Between the first aged
  // estimate and then a map may carry no grant at all, and nothing is checked.
  function automatic string busy_grants_check(string where, int t);
    int k = t % sink.RING;
    int period = sh_poll & 'hFF;
    int limit = (sh_poll >> 8) & 'hFF;
    int words = (sh_poll >> 16) & 'hFFFF;
    int live = busy_live(t - 2);

    if (live == busy_reported()) begin
      if (sink.map_ngrant[k] == 0)
        fail($sformatf("%s: map %0d has no grant under backlog", where, t));
      return "backlog";
    end
    if (live != 0 || 1024 - busy_live(t - 2 - (period - 1)) < period * limit)
      return $sformatf("%0d live", live);
    if (sink.map_ngrant[k] != limit)
      fail($sformatf("%s: map %0d has %0d grants with every estimate aged, expected POLL_LIMIT %0d",
                     where, t, sink.map_ngrant[k], limit));
    for (int i = 0; i < sink.map_ngrant[k] && i < sink.MAX_GRANTS; i++)
      if (sink.grant_len[k][i] != words)
        fail($sformatf("%s: map %0d grant %0d to allocation %0d has %0d words, expected %0d",
                       where, t, i, sink.grant_alloc[k][i], sink.grant_len[k][i], words));
    return "polls";
  endfunction

  // Slip in frame g at the given offset from the map end seen one frame earlier, then the
  // maps of the two runs that follow it.
  task automatic realign_busy_at(int cutoff, int offset, string expected);
    int g = tb_frame;
    int mismatches = sb.errors;  // scoreboard errors before the slip
    int ended = sink.map_done_fcycle[(g + 1) % sink.RING];
    int slot = (g + 2) % sink.RING;
    string where = $sformatf("CUTOFF %0d offset %0d", cutoff, offset);
    string estimates[2];
    longint s;
    string seen;

    if (sink.map_frame[(g + 1) % sink.RING] != g + 1 || sink.map_aborted[(g + 1) % sink.RING] ||
        sink.map_done_frame[(g + 1) % sink.RING] != g - 1) begin
      fail($sformatf("map %0d not delivered in frame %0d, no end to measure from", g + 1, g - 1));
      ended = 6000;
    end
    s = frame_start(g) + ended + offset;
    realign_at(s);
    busy_slips++;

    // The map of frame g + 2 may be closed with an abort mark as soon as the slip comes.
    sink.discarded_through = g + 2;
    wait_cycles(s + 2 - cycle);
    brx.clear();
    sink.last_frame = -1;

    // map of the frame's own run, cut by the slip or sent before it
    wait_frame_cycle(g + 3, 0);
    if (sink.map_frame[slot] != g + 2) seen = "no map";
    else if (sink.map_aborted[slot])
      seen = $sformatf("aborted %0d cycles after the strobe", sink.map_done_cycle[slot] - s);
    else if (sink.map_done_cycle[slot] < s)
      seen = $sformatf("ended %0d cycles before the strobe", s - sink.map_done_cycle[slot]);
    else seen = $sformatf("sent whole %0d cycles after the strobe", sink.map_done_cycle[slot] - s);

    // maps of the realigned cutoff and the run after it
    for (int t = g + 3; t <= g + 4; t++) begin
      int k = t % sink.RING;
      estimates[t - g - 3] = "-";
      if (sink.map_frame[k] != t) fail($sformatf("%s: no map %0d after the slip", where, t));
      else if (sink.map_aborted[k]) fail($sformatf("%s: map %0d aborted", where, t));
      else estimates[t - g - 3] = busy_grants_check(where, t);
    end
    if (estimates[0] != expected || estimates[1] != expected)
      fail($sformatf("%s: maps %0d and %0d found %s and %s, expected %s", where, g + 3, g + 4,
                     estimates[0], estimates[1], expected));
    if (sb.errors != mismatches)
      fail($sformatf("%s: %0d scoreboard mismatches", where, sb.errors - mismatches));
    $display("%6d  %5d  %6d  %11d  %-42s  %6d  %6d  %s, %s", cutoff, g, offset, ended + offset, seen,
             sink.map_ngrant[(g + 3) % sink.RING], sink.map_ngrant[(g + 4) % sink.RING],
             estimates[0], estimates[1]);
  endtask

  // Population of 128 silent ONUs with 1,024 saturated allocations, with the given CUTOFF and
  // STALE_FRAMES in its commit.
  task automatic realign_busy_start(int cutoff, int stale);
    start_up();
    foreach (busy_report_frame[a]) busy_report_frame[a] = -1;
    busy_watch = 1'b1;
    global_write(REG_CUTOFF, cutoff);
    if (stale != sh_stale) global_write(REG_STALE, stale);
    silent_population(128, 8, 0, 1'b1);
    counters_clear();
    reg_write(REG_FLAGS, (1 << FL_DEADLINE));
    $display("cutoff  frame  offset  frame cycle  map of the frame's own run                  grants  next    estimates");
    wait_frame_mod3(0);
  endtask

  // Third map after the last slip, then the counts. Each reported allocation asked for millions
  // of words, so an estimate that aged was still above 0 and counts once in STALE.
  task automatic realign_busy_end(bit aged);
    int g = tb_frame - 3;
    int last_report = -1;
    int live;

    wait_frame_cycle(g + 4, 20000);
    if (sink.map_frame[(g + 5) % sink.RING] != g + 5 || sink.map_aborted[(g + 5) % sink.RING])
      fail($sformatf("map %0d not delivered after the last slip", g + 5));
    counter_expect(CNT_SLIP, busy_slips, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");

    live = busy_live(g + 4);
    if (live != (aged ? 0 : busy_reported()))
      fail($sformatf("%0d of %0d reported estimates live in the run for frame %0d", live,
                     busy_reported(), g + 4));
    counter_expect(CNT_STALE, aged ? busy_reported() : 0, "STALE");
    foreach (busy_report_frame[a])
      if (busy_report_frame[a] > last_report) last_report = busy_report_frame[a];
    note($sformatf("%0d slips, %0d maps seen, %0d records checked by the scoreboard", busy_slips,
                   sink.maps_seen, sb.records_checked));
    note($sformatf("%0d allocations reported, the last in frame %0d", busy_reported(),
                   last_report));
  endtask

  task automatic test_realign_busy();
    int offsets_1[8] = '{-500, -150, -20, -3, 0, 2, 4, 16};
    int sf;

    // CUTOFF 0
    realign_busy_start(0, sh_stale);
    foreach (busy_offsets[i]) realign_busy_at(0, busy_offsets[i], "backlog");

    // CUTOFF 1
    global_write(REG_CUTOFF, 1);
    commit(1'b1, 0, -1, sf);
    wait_frame(sf + 2);
    wait_frame_mod3(0);
    foreach (offsets_1[i]) realign_busy_at(1, offsets_1[i], "polls");
    realign_busy_end(1'b1);
  endtask

  task automatic test_realign_backlog();
    realign_busy_start(1, 0);
    foreach (busy_offsets[i]) realign_busy_at(1, busy_offsets[i], "backlog");
    realign_busy_end(1'b0);
  endtask
