  // SLIPS DURING A RUN
  // The population of map_deadline, whose runs take the longest: 1,024 allocations with random
  // weights on 256 ONUs with an overhead of 32 words, and up to 255 polls. Every allocation
  // reports a saturated queue and STALE_FRAMES is 0, so every run is backlogged. The ONUs send
  // no burst, and with MISS_LIMIT 0 they stay in service. Seven allocations own a pinned slot.
  // The last slot has SIZE 0, so its notices are truncated and place nothing.
  localparam int CUT_SLOTS = 7;
  int cut_alloc[CUT_SLOTS] = '{5, 133, 262, 391, 520, 700, 1001};
  int cut_offset[CUT_SLOTS] = '{5000, 20000, 40000, 60000, 80000, 90000, 97000};
  int cut_size[CUT_SLOTS] = '{400, 400, 300, 300, 200, 200, 0};
  int cut_demand[longint];  // by frame x 32 + slot
  int cut_slips = 0;

  task automatic cut_start(int cutoff, int deadline);
    int sf;
    start_up();
    reg_write(REG_MISS_LIMIT, 0);
    for (int p = 0; p < 4; p++) profile_write(p, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    global_write(REG_CUTOFF, cutoff);
    global_write(REG_DEADLINE, deadline);
    global_write(REG_STALE, 0);
    pop.place_onus(sh_teq);
    onus_preset(0, 256, 4, 0);
    for (int a = 0; a < 1024; a++) begin
      sla_set(a, 0, 0, 100000, 1 + pop.rnd() % 255, a / 4);
      pop.saturate(a);
    end
    for (int s = 0; s < CUT_SLOTS; s++) pin_write(s, cut_offset[s], cut_size[s], cut_alloc[s]);
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    wait_frame(service_frame(sf, 256) + 2);
    for (int o = 0; o < 256; o++) pop.silent[o] = 1'b1;
    pop.reports_on = 1'b0;

    // one report of a saturated queue from every allocation
    wait_frame_cycle(tb_frame + 1, 1000);
    for (int a = 0; a < 1024; a++) rpt.push(pop.report_beat(a, a / 4, tb_frame, pop.OCC_FULL));
    while (rpt.level != 0 || s_rpt_tvalid) @(posedge clk);
    wait_frame(tb_frame + 2);
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
  endtask

  function automatic int cut_want(int t, int s);
    if (cut_size[s] == 0) return 20;
    if (s == 0 && t % 2 == 0) return 450;
    return 40 + (7 * t + 29 * s) % 250;
  endfunction

  function automatic void cut_notice(int t, int s, int demand, longint at);
    longint key = longint'(t) * 32 + s;
    if (!cut_demand.exists(key)) cut_demand[key] = 0;
    cut_demand[key] += demand;
    void'(ntc.push(notice_beat(cut_alloc[s], t, demand), at));
  endfunction

  // One notice for every slot and frame from first to last.
  function automatic void cut_notices(int first, int last);
    for (int t = first; t <= last; t++)
      for (int s = 0; s < CUT_SLOTS; s++) cut_notice(t, s, cut_want(t, s), cycle);
  endfunction

  // Words of the pinned grant of slot s in frame t, from the notices sent.
  function automatic int cut_words(int t, int s);
    longint key = longint'(t) * 32 + s;
    int demand = cut_demand.exists(key) ? cut_demand[key] : 0;
    if (NOTICE_EN == 0) return 0;
    return (demand < cut_size[s]) ? demand : cut_size[s];
  endfunction

  function automatic void cut_pinned_expect(int t, string where);
    for (int s = 0; s < CUT_SLOTS; s++)
      expect_pinned(t, cut_alloc[s], cut_words(t, s), $sformatf("%s slot %0d", where, s));
  endfunction

  // Realigns in cycle s and tells whether the map of frame t, whose run the slip cuts, had
  // started. A map whose output had not started by then may follow only as its header and an
  // aborted trailer with no record (Time base).
  task automatic cut_slip(longint s, int t, output bit started);
    realign_at(s);
    wait_cycles(s + 2 - cycle);
    started = sink.map_frame[t % sink.RING] == t;
    brx.clear();
    sink.last_frame = -1;
    cut_slips++;
  endtask

  function automatic void cut_unsent_expect(int t, bit started);
    int k = t % sink.RING;
    if (!started && sink.map_frame[k] == t && !(sink.map_aborted[k] && sink.map_records[k] == 0))
      fail($sformatf("map %0d sent with records after a slip that came before its output started", t));
  endfunction

  // How map t ended, with its trailer's cycle counted from cycle s.
  function automatic string cut_map(int t, longint s);
    int k = t % sink.RING;
    if (sink.map_frame[k] != t) return "no map";
    return $sformatf("%s at %0d", sink.map_aborted[k] ? $sformatf("%0d records, aborted", sink.map_records[k]) :
                     $sformatf("%0d grants", sink.map_ngrant[k]), sink.map_done_cycle[k] - s);
  endfunction

  // REALIGN TWICE
  // Strobes of each pair, in cycles from word 0 of frame g, whose run starts at its cutoff in
  // frame cycle 1. Its map is complete about 4,660 cycles later, so both realigned cutoffs
  // come in the first 1,500 cycles of the run. They are at least 64 cycles apart, so that their read-outs do not
  // overlap.
  int twice_first[6] = '{40, 100, 300, 600, 1000, 1400};
  int twice_second[6] = '{110, 700, 400, 1400, 1100, 1500};
  longint twice_expired = 0;

  task automatic twice_at(int first, int second);
    int g;
    int mismatches = sb.errors;
    int expired = 0;
    int pinned = 0;
    longint s1;
    longint s2;
    bit started;
    bit kept_started;

    // notices for every frame around the slips, sent after the cutoff of frame g - 1
    wait_frame_mod3(2);
    g = tb_frame + 1;
    wait_frame_cycle(g - 1, 1000);
    cut_notices(g + 2, g + 6);
    wait_frame(g);

    // The first realign discards the map of frame g + 2 and keeps the cutoff of frame g + 1,
    // and a notice between the two cutoffs adds to the cell that the newer one reads. The
    // second strobe is placed before the first moves the time base.
    s1 = frame_start(g) + first;
    s2 = frame_start(g) + second;
    sink.discarded_through = g + 2;
    cut_slip(s1, g + 2, started);
    cut_notice(g + 4, 1, 25, cycle + 40);
    cut_slip(s2, g + 3, kept_started);
    for (int s = 0; s < CUT_SLOTS; s++) if (cut_words(g + 3, s) > 0) expired++;
    twice_expired += expired;

    // maps of the newer cutoff and the two runs after it
    wait_frame_cycle(g + 4, 10000);
    cut_unsent_expect(g + 2, started);
    if (sink.map_frame[(g + 3) % sink.RING] == g + 3)
      fail($sformatf("map %0d sent for the frame of a replaced cutoff", g + 3));
    for (int t = g + 4; t <= g + 6; t++) begin
      int k = t % sink.RING;
      string where = $sformatf("pair %0d/%0d map %0d", first, second, t);
      if (sink.map_frame[k] != t || sink.map_aborted[k]) begin
        fail($sformatf("%s not delivered after the slips", where));
        continue;
      end
      if (sink.map_ngrant[k] == sink.map_npinned[k]) fail($sformatf("%s has no DBA grant under backlog", where));
      cut_pinned_expect(t, where);
    end
    for (int s = 0; s < CUT_SLOTS; s++) pinned += cut_words(g + 4, s);
    if (sb.errors != mismatches)
      fail($sformatf("pair %0d/%0d: %0d scoreboard mismatches", first, second, sb.errors - mismatches));
    $display("%5d  %5d  %6d  %-26s  %-20s  %7d  %6d  %5d", g, first, second, cut_map(g + 2, s1),
             cut_map(g + 4, s1), expired, sink.map_npinned[(g + 4) % sink.RING], pinned);
  endtask

  task automatic test_realign_twice();
    // The model takes a run to last from 2,000 to 6,000 cycles.
    sb.model.run_min = 2000;
    sb.model.run_max = 6000;
    cut_start(1, 60000);
    $display("Maps of the cut run and of the newer cutoff end the given number of cycles after the first strobe.");
    $display("frame  first  second  map of the cut run          map of the newer one  expired  pinned  words");
    foreach (twice_first[i]) twice_at(twice_first[i], twice_second[i]);

    counter_expect(CNT_SLIP, cut_slips, "SLIP");
    flag_expect(FL_SLIP, 1'b1, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    if (sb.model.kept_dropped != $size(twice_first))
      fail($sformatf("the model replaced %0d kept cutoffs, expected %0d", sb.model.kept_dropped, $size(twice_first)));
    notice_counter_expect(6, twice_expired, "NTC_EXPIRED");
    notice_counters_check();
    note($sformatf("%0d slips, %0d maps seen, %0d records checked by the scoreboard", cut_slips, sink.maps_seen,
                   sb.records_checked));
  endtask
