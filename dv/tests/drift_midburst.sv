  // The jumper leaves its drift window while bursts of maps already delivered are still due.
  // Its neighbours sit on the edges of the window, ONU 0 early and ONU 2 late, and must
  // neither suspend nor count rogue words. In the full build the jumper also holds a pinned
  // burst in mid-frame, so it has two bursts in a frame. Pass 1 moves it late between two of
  // its bursts, and pass 2 moves it early inside a burst, after its first lit word and ahead
  // of its delimiter. An OPEN_LEAD of 24 words keeps the early delimiter in its lock window.
  localparam int DM_ONUS = 4;
  localparam int DM_JUMPER = 1;
  localparam int DM_PIN_ALLOC = 3;  // second allocation of the jumper
  localparam int DM_PIN_OFFSET = 50000;
  localparam int DM_PIN_SIZE = 100;
  localparam int DM_MARGIN = 16;  // ceil(512 / 32), DRIFT_WINDOW after reset
  localparam int DM_INSIDE = 480;
  localparam int DM_OUTSIDE = 600;
  localparam int DM_STEP_WORD = 25000;
  localparam int DM_STEP_LEAD = 32;  // inside the preamble of 64 words

  longint dm_granted[2];
  bit dm_notices_on = 1'b0;
  int dm_suspend_events = 0;
  longint dm_rogue_words = 0;

  // Bursts of the jumper in map t with their delimiter at or after word index from.
  function automatic int dm_bursts(int t, longint from = 0);
    int slot = t % 16;
    int n = 0;
    if (sink.map_frame[slot] != t || sink.map_aborted[slot]) begin
      fail($sformatf("map %0d is not in the framer sink", t));
      return 0;
    end
    for (int b = 0; b < sink.map_nburst[slot]; b++) begin
      profile_t pr = ep_prof[epoch_of_map(t)][sink.burst_prof[slot][b]];
      longint delim = word_index(t, sink.burst_start[slot][b] + pr.guard + pr.preamble);
      if (sink.burst_onu[slot][b] == DM_JUMPER && delim >= from) n++;
    end
    return n;
  endfunction

  // Inside the extent plus margin of some burst of maps t - 1 to t + 1.
  function automatic bit dm_covered(longint w);
    int t = tb_origin_frame + int'(w / FRAME_WORDS);
    for (int f = t - 1; f <= t + 1; f++) begin
      int slot = f % 16;
      if (sink.map_frame[slot] != f || sink.map_aborted[slot]) continue;
      for (int b = 0; b < sink.map_nburst[slot]; b++) begin
        profile_t pr = ep_prof[epoch_of_map(f)][sink.burst_prof[slot][b]];
        int s = sink.burst_start[slot][b];
        int d = s + pr.guard + pr.preamble;
        int c = d + pr.close_lag;
        int l = s + sink.burst_len[slot][b] - 1;
        if (w >= word_index(f, d - pr.reset_lead) - DM_MARGIN && w <= word_index(f, (c > l) ? c : l) + DM_MARGIN)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Rogue words by frame of the jumper's bursts in maps first to last, for an arrival pre bits
  // off before word step_word and pre + step from it on. The dark gap that a late step leaves
  // lies inside the burst's own extent, so every word of the span is tried.
  function automatic void dm_rogue_expect(int first, int last, int pre, int step, longint step_word,
                                          ref int rogue[int]);
    for (int t = first; t <= last; t++) begin
      int slot = t % 16;
      if (sink.map_frame[slot] != t || sink.map_aborted[slot]) continue;
      for (int b = 0; b < sink.map_nburst[slot]; b++) begin
        profile_t pr = ep_prof[epoch_of_map(t)][sink.burst_prof[slot][b]];
        longint start = word_index(t, sink.burst_start[slot][b] + pr.guard);
        longint stop = word_index(t, sink.burst_start[slot][b] + sink.burst_len[slot][b]);
        longint lit_first = (32 * start + pre + ((start >= step_word) ? step : 0)) / 32;
        longint lit_last = (32 * stop + pre + ((stop >= step_word) ? step : 0) - 1) / 32;
        if (sink.burst_onu[slot][b] != DM_JUMPER) continue;
        for (longint w = lit_first; w <= lit_last; w++) begin
          int f = tb_origin_frame + int'(w / FRAME_WORDS);
          if (dm_covered(w)) continue;
          if (!rogue.exists(f)) rogue[f] = 0;
          rogue[f]++;
        end
      end
    end
  endfunction

  function automatic int dm_model_rogue(int f);
    return sb.model.rogue_frame_count.exists(f) ? sb.model.rogue_frame_count[f] : 0;
  endfunction

  // Granted words of the jumper's two allocations in every delivered map.
  task automatic dm_watch_grants();
    int seen = sink.maps_seen;
    forever begin
      @(posedge clk);
      while (seen != sink.maps_seen) begin
        int slot = sink.last_frame % 16;
        seen++;
        if (seen != sink.maps_seen) fail("two maps delivered in one cycle");
        if (sink.map_aborted[slot]) continue;
        for (int g = 0; g < sink.map_ngrant[slot]; g++)
          if (sink.grant_alloc[slot][g] == 2 * DM_JUMPER || sink.grant_alloc[slot][g] == DM_PIN_ALLOC)
            dm_granted[sink.grant_alloc[slot][g] - 2 * DM_JUMPER] += sink.grant_len[slot][g];
      end
    end
  endtask

  // One notice a frame fills the pinned slot three frames ahead.
  task automatic dm_feed_notices();
    while (dm_notices_on) begin
      void'(notice_at(tb_frame, 10000, DM_PIN_ALLOC, tb_frame + 3, DM_PIN_SIZE));
      wait_frame(tb_frame + 1);
    end
  endtask

  // Every burst of the jumper is matched, also those out of the window, so both counters of
  // each allocation hold exactly the words granted.
  task automatic dm_stats_expect();
    longint value;
    longint c0;
    longint c1;
    if (STAT_EN == 0) return;
    for (int i = 0; i < 2; i++)
      for (int c = 0; c < 2; c++) begin
        stat_read(c, 2 * DM_JUMPER + i, value, c0, c1);
        if (value != dm_granted[i])
          fail($sformatf("allocation %0d counts %0d %s words, %0d granted", 2 * DM_JUMPER + i, value,
                         c ? "received" : "granted", dm_granted[i]));
      end
    note($sformatf("allocations %0d and %0d granted and received %0d and %0d words", 2 * DM_JUMPER,
                   DM_PIN_ALLOC, dm_granted[0], dm_granted[1]));
  endtask

  task automatic dm_arrivals_expect(int jumper_err);
    int want[DM_ONUS] = '{-512, jumper_err, 512, -200};
    for (int o = 0; o < DM_ONUS; o++)
      if (sb.model.last_err[o] != want[o])
        fail($sformatf("ONU %0d arrives %0d bits off, expected %0d", o, sb.model.last_err[o], want[o]));
  endtask

  // One move of the jumper out of its window. Without in_burst the arrival steps at word
  // DM_STEP_WORD of frame t. With it, the map of frame t places the step DM_STEP_LEAD words
  // ahead of the delimiter of the jumper's first burst from word from_word.
  task automatic dm_pass(int pass, int pre, int step, bit in_burst, int from_word);
    int t = tb_frame + 3;
    longint step_word;
    longint suspend_before = sb.model.n_suspend;
    int cut_frame;
    int events = 0;
    int rogue[int];
    int sum = 0;

    reg_write(REG_FLAGS, 1 << FL_SUSPEND);
    flag_expect(FL_SUSPEND, 1'b0, "SUSPEND before the move");
    if (in_burst) pop.arrival_step_in_burst(DM_JUMPER, step, t, from_word, DM_STEP_LEAD);
    else pop.arrival_step(DM_JUMPER, step, word_index(t, DM_STEP_WORD));

    // where the step lands
    wait_frame(t - 1);
    if (sink.last_frame < t) fail($sformatf("pass %0d: map %0d not delivered by frame %0d", pass, t, t - 1));
    if (pop.step_frame[DM_JUMPER] >= 0) fail($sformatf("pass %0d: no burst of the jumper in map %0d took the step", pass, t));
    step_word = pop.step_index[DM_JUMPER];
    if (in_burst) begin
      int slot = t % 16;
      bit found = 1'b0;
      for (int b = 0; b < sink.map_nburst[slot]; b++) begin
        profile_t pr = ep_prof[epoch_of_map(t)][sink.burst_prof[slot][b]];
        int s = sink.burst_start[slot][b];
        if (sink.burst_onu[slot][b] == DM_JUMPER && word_index(t, s + pr.guard) <= step_word &&
            word_index(t, s + pr.guard + pr.preamble) > step_word)
          found = 1'b1;
      end
      if (!found) fail($sformatf("pass %0d: step at word %0d of frame %0d lies in no preamble of the jumper", pass,
                                 step_word % FRAME_WORDS, t));
    end

    // the arrival moves while delivered maps still hold bursts of the jumper
    while (cycle < word_cycle(step_word)) @(posedge clk);
    if (sink.last_frame < t + 1)
      fail($sformatf("pass %0d: map %0d not delivered when the arrival moves", pass, t + 1));
    if (sb.model.n_suspend != suspend_before) fail($sformatf("pass %0d: suspension before the arrival moved", pass));
    for (int f = t; f <= sink.last_frame; f++) events += dm_bursts(f, step_word);
    if (events == 0) fail($sformatf("pass %0d: no burst of the jumper due after the step", pass));
    if (NOTICE_EN != 0 && dm_bursts(t) == dm_bursts(t, step_word))
      fail($sformatf("pass %0d: map %0d has no burst of the jumper ahead of the step", pass, t));
    note($sformatf("pass %0d: arrival moves by %0d bits at word %0d of frame %0d, jumper's bursts due in delivered maps %0d",
                   pass, step, step_word % FRAME_WORDS, t, events));

    // first arrival outside the window
    while (sb.model.n_suspend == suspend_before && tb_frame < t + 4) @(posedge clk);
    if (sb.model.n_suspend == suspend_before) begin
      fail($sformatf("pass %0d: the jumper was not suspended", pass));
      return;
    end
    cut_frame = (tb_fcycle < cutoff_now()) ? tb_frame : tb_frame + 1;
    reg_expect_soon(REG_MON_ONU, (1 << 8) | DM_JUMPER, 32'h3FF, "MON_ONU after the move");
    flag_expect(FL_SUSPEND, 1'b1, "SUSPEND");
    if (sb.model.last_err[DM_JUMPER] != pre + step)
      fail($sformatf("pass %0d: first arrival outside the window is %0d bits off, expected %0d", pass,
                     sb.model.last_err[DM_JUMPER], pre + step));

    // rogue words of the frame of the step, read in the next frame
    wait_frame_cycle(t + 1, 20000);
    dm_rogue_expect(t - 2, t + 1, pre, step, step_word, rogue);
    reg_count_expect(REG_CNT_ROGUE_FRAME, (ROGUE_EN && rogue.exists(t)) ? rogue[t] : 0, "ROGUE_FRAME");

    // bursts planned before the next cutoff stay, later maps leave the jumper out
    wait_frame(cut_frame + 4);
    if (dm_bursts(cut_frame + 1) == 0)
      fail($sformatf("pass %0d: map %0d, planned before the suspension, lost the jumper", pass, cut_frame + 1));
    for (int f = cut_frame + 2; f <= cut_frame + 3; f++)
      if (dm_bursts(f) != 0) fail($sformatf("pass %0d: map %0d, planned after the suspension, grants the jumper", pass, f));
    events = 0;
    for (int f = t; f <= cut_frame + 1; f++) events += dm_bursts(f, step_word);
    dm_suspend_events += events;
    if (sb.model.n_suspend != suspend_before + events)
      fail($sformatf("pass %0d: model counts %0d suspensions, %0d bursts of the jumper arrived outside", pass,
                     sb.model.n_suspend - suspend_before, events));
    reg_count_expect(REG_CNT_MON_SUSPEND, dm_suspend_events, "MON_SUSPEND");
    reg_expect(REG_MON_ONU, (1 << 8) | DM_JUMPER, 32'h3FF, "MON_ONU");
    reg_count_expect(REG_CNT_MON_MISSING, 0, "MON_MISSING");
    reg_count_expect(REG_CNT_MON_UNMATCHED, 0, "MON_UNMATCHED");
    flag_expect(FL_MISS_BURST, 1'b0, "MISS_BURST");
    flag_expect(FL_UNMATCHED, 1'b0, "UNMATCHED");
    dm_arrivals_expect(pre + step);
    for (int o = 0; o < DM_ONUS; o++) begin
      onu_ctx_expect(o);
      if (sb.model.onu_state[o] != ((o == DM_JUMPER) ? OST_SUSPENDED : OST_SERVICE))
        fail($sformatf("pass %0d: ONU %0d in model state %0d", pass, o, sb.model.onu_state[o]));
    end

    // rogue words come from the jumper outside its window alone
    rogue.delete();
    dm_rogue_expect(t - 2, cut_frame + 3, pre, step, step_word, rogue);
    for (int f = t - 2; f <= cut_frame + 3; f++) begin
      int want = rogue.exists(f) ? rogue[f] : 0;
      if (dm_model_rogue(f) != want)
        fail($sformatf("pass %0d: model counts %0d rogue words in frame %0d, the jumper's light gives %0d", pass,
                       dm_model_rogue(f), f, want));
      sum += want;
    end
    dm_rogue_words += sum;
    if (sb.model.n_rogue != dm_rogue_words)
      fail($sformatf("pass %0d: model counts %0d rogue words, the jumper's light gives %0d", pass, sb.model.n_rogue,
                     dm_rogue_words));
    reg_count_expect(REG_CNT_ROGUE_TOTAL, ROGUE_EN ? dm_rogue_words : 0, "ROGUE_TOTAL");
    dm_stats_expect();
    note($sformatf("pass %0d: suspended from the cutoff of frame %0d, %0d suspensions, %0d rogue words", pass,
                   cut_frame, events, sum));
  endtask

  task automatic test_drift_midburst();
    int sf;
    int ready;
    int limit;
    onu_t moved;

    start_up();
    // a threshold above the window, so no ONU is corrected back on time
    reg_write(REG_DRIFT_THRESH, {12'd0, 4'd4, 16'd1000});
    profile_write(0, prof_make(32, 64, 32, 80, 24, 40));

    // four ONUs on the window's edges and inside it, the jumper with a pinned allocation
    pop.place_onus(sh_teq);
    pop.meas_on = 1'b1;
    pop.energy_on = 1'b1;
    pop.drift_bits[0] = -512;
    pop.drift_bits[DM_JUMPER] = DM_INSIDE;
    pop.drift_bits[2] = 512;
    pop.drift_bits[3] = -200;
    for (int o = 0; o < DM_ONUS; o++) begin
      onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 0, 2 * o, 2});
      sla_set(2 * o, 64 * 50, 64 * 400, 20000, 8, o);
      pop.load[2*o] = 64 * 300;
    end
    sla_set(DM_PIN_ALLOC, 0, 0, 100000, 0, DM_JUMPER);
    pin_write(0, DM_PIN_OFFSET, DM_PIN_SIZE, DM_PIN_ALLOC);
    dm_granted = '{0, 0};
    fork
      dm_watch_grants();
    join_none
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready = service_frame(sf, DM_ONUS);
    dm_notices_on = 1'b1;
    fork
      dm_feed_notices();
    join_none

    // every ONU inside its window
    wait_frame(ready + 2);
    dm_arrivals_expect(DM_INSIDE);
    if (sb.model.n_suspend != 0 || sb.model.n_rogue != 0 || sb.model.n_missing != 0)
      fail("suspension, rogue word or missing burst before the move");
    reg_count_expect(REG_CNT_ROGUE_TOTAL, 0, "ROGUE_TOTAL");

    // pass 1, late between two bursts
    dm_pass(1, DM_INSIDE, DM_OUTSIDE - DM_INSIDE, 1'b0, 0);

    // a new preset brings the jumper back early but inside
    pop.drift_bits[DM_JUMPER] = DM_OUTSIDE;
    pop.arrival_step(DM_JUMPER, 0, 0);
    pop.eqd_check[DM_JUMPER] = 1'b0;
    moved = sh_onu[DM_JUMPER];
    moved.preset = pop.eqd_req[DM_JUMPER] - DM_OUTSIDE - DM_INSIDE;
    onu_write(DM_JUMPER, moved);
    commit(1'b1, 0, -1, sf);
    wait_onu_state(DM_JUMPER, OST_SERVICE, 12, "back in service");
    limit = tb_frame + 6;
    while (sb.model.last_err[DM_JUMPER] == DM_OUTSIDE && tb_frame < limit) @(posedge clk);
    wait_frame(tb_frame + 2);
    dm_arrivals_expect(-DM_INSIDE);
    if (sb.model.n_suspend != dm_suspend_events) fail("suspension while the jumper is back inside");

    // pass 2, early inside a burst, the pinned one where there is one
    dm_pass(2, -DM_INSIDE, DM_INSIDE - DM_OUTSIDE, 1'b1, NOTICE_EN ? DM_PIN_OFFSET : 0);

    dm_notices_on = 1'b0;
    if (NOTICE_EN != 0) notice_counters_check();
    monitor_counters_expect();
    if (brx.strobes_exact[SK_RESET] == 0 || brx.strobes_missing[SK_RESET] != 0)
      fail("receiver strobes not checked");
    brx.print_summary();
  endtask
