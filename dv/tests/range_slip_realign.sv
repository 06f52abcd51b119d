  // WINDOWS AND PASS KINDS
  localparam int REALIGNED_EQD_MAX = 320000;
  localparam int REALIGNED_RESP = 12;
  localparam int REALIGNED_SPREAD = 200;
  localparam int REALIGNED_FIRST = 0;  // first ranging window, an earlier one outstanding
  localparam int REALIGNED_RETRY = 1;  // retry after one failed attempt at RANGE_RETRY 2
  localparam int REALIGNED_DISCOVERY = 2;
  localparam int REALIGNED_DISC_ONU = 9;
  int realigned_slips = 0;

  // STROBES AND READ-OUT AT THE PORTS
  // s_ntc_tready is low from each cutoff for the 32 cycles of its read-out, so in the full
  // build it shows the realigned cutoffs. The min build holds it high.
  bit realigned_watch = 1'b0;
  bit realigned_ready = 1'b1;
  longint realigned_strobe_at[$];
  longint realigned_ready_edge[$];  // cycles in which s_ntc_tready changes

  always @(negedge clk)
    if (realigned_watch) begin
      if (frame_strobe) realigned_strobe_at.push_back(cycle);
      if (s_ntc_tready != realigned_ready) realigned_ready_edge.push_back(cycle);
      realigned_ready = s_ntc_tready;
    end

  // Strobes out of place in cycle s, and with twice set in cycle s + 1 as well. The second
  // schedule is set at the falling edge of the first strobe, after the driver has taken its
  // next start from the first.
  task automatic realigned_strobes(longint s, bit twice);
    slip_realign(s);
    while (cycle < s) @(negedge clk);
    if (cycle != s || !frame_strobe) abort_test($sformatf("strobe for cycle %0d not seen at cycle %0d", s, cycle));
    if (twice) slip_realign(s + 1);
    wait_cycles(s + 40 - cycle);
    brx.clear();
    sink.last_frame = -1;
  endtask

  // Map t after the slip in cycle s: none, or closed with the abort mark.
  function automatic string realigned_unsent(int t, longint s, string where);
    int slot = t % sink.RING;
    if (sink.map_frame[slot] != t || sink.map_done_cycle[slot] <= s) return "none";
    if (sink.map_aborted[slot]) return $sformatf("aborted with %0d", sink.map_records[slot]);
    fail($sformatf("%s map %0d planned before the slip delivered after it with %0d records", where, t,
                   sink.map_records[slot]));
    return "sent";
  endfunction

  // Checks the window records of map t, and tells whether it carries EqD eqd for the ONU.
  function automatic int realigned_windows(int t, bit [3:0] kind, int onu, int grant, int unsigned eqd,
                                           output bit update, input string where);
    int slot = t % sink.RING;
    update = 1'b0;
    if (sink.map_frame[slot] != t || sink.map_aborted[slot]) begin
      fail($sformatf("%s map %0d missing or aborted", where, t));
      return 0;
    end
    foreach (sink.eqd_onu[slot][i])
      if (i < sink.map_neqd[slot] && sink.eqd_onu[slot][i] == onu && sink.eqd_value[slot][i] == eqd) update = 1'b1;
    for (int w = 0; w < sink.map_nwin[slot]; w++)
      if (sink.win_kind[slot][w] != kind || sink.win_start[slot][w] != grant ||
          (kind == RT_RANGING && sink.win_onu[slot][w] != onu))
        fail($sformatf("%s map %0d window record of kind %0d for ONU %0d at word %0d, expected kind %0d at %0d",
                       where, t, sink.win_kind[slot][w], sink.win_onu[slot][w], sink.win_start[slot][w], kind, grant));
    return sink.map_nwin[slot];
  endfunction

  // ONU context read at the port against a fixed state and EqD (negative for any), then the model.
  task automatic realigned_context(int onu, int state, longint eqd, string where, output bit [127:0] entry);
    table_read(TBL_OCTX, onu, entry);
    if (entry[26:24] != state || (eqd >= 0 && entry[21:0] != eqd))
      fail($sformatf("%s context of ONU %0d in state %0d with EqD %0d in frame %0d, expected state %0d EqD %0d", where,
                     onu, entry[26:24], entry[21:0], tb_frame, state, eqd));
    onu_ctx_expect(onu);
  endtask

  // Pass p ranges ONU p, or with a discovery window finds ONU REALIGNED_DISC_ONU, with the slip
  // in frame cycle fcycle.
  task automatic realigned_pass(int p, int kind, bit twice, int fcycle, int unsigned eqd);
    bit disc = kind == REALIGNED_DISCOVERY;
    int onu = disc ? REALIGNED_DISC_ONU : p;
    int b = prof_overhead(sh_prof[0]) + 8;
    int ew = (REALIGNED_EQD_MAX + 31) / 32;
    int grant = FRAME_WORDS - (ew + REALIGNED_RESP + b + (disc ? REALIGNED_SPREAD : 0)) + ew;
    int decided = (twice && !disc) ? 2 : 1;
    int cancelled_want = (kind == REALIGNED_FIRST ? 1 : 0) + (twice ? 1 : 0);
    bit kept = !(disc && twice);
    longint unsigned windows = sb.model.n_windows;
    longint unsigned cancelled = sb.model.n_cancelled;
    longint disc_answers = pop.disc_answers_sent;
    int mismatches = sb.errors;
    string name = "first";
    string where;
    bit [31:0] range_fail, value;
    bit [127:0] entry;
    bit update;
    int swap, f, g, slot, last_map, strobe_fcycle;
    int second_gap = -1, ready_from = -1, ready_cycles = -1;
    int window_frame = -1, window_records = 0, update_frame = -1;
    longint s;
    string unsent;

    if (disc) name = "discovery";
    else if (kind == REALIGNED_RETRY) name = "retry";
    where = $sformatf("pass %0d, %s:", p, name);
    if (twice) where = $sformatf("pass %0d, %s, two strobes:", p, name);
    reg_read(REG_CNT_RANGE_FAIL, range_fail);
    if (disc) begin
      // DISCOVERY REQUEST
      // Every ONU of the earlier passes is in service, so the request is the only candidate.
      onu_delay(onu, eqd);
      pop.disc_answer[onu] = 1'b1;
      wait_frame_cycle(tb_frame + 1, 1000);
      f = tb_frame;
      if (sb.model.win_out || sb.model.disc_pending)
        abort_test($sformatf("%s window outstanding or request pending before DISC_NOW", where));
      reg_write(REG_RANGE_CMD, 32'h1);
      windows = sb.model.n_windows;
    end else begin
      // ONU p enters MODE 1 at the swap, and the swap frame's cutoff decides its first window
      onu_delay(onu, eqd);
      onus_ranging(onu, 1, 1, 0);
      sla_set(onu, 64 * 50, 64 * 300, 20000, 8, onu);
      pop.load[onu] = 64 * 200;
      pop.range_answer[onu] = kind == REALIGNED_FIRST;
      reg_write(REG_RANGE_RETRY, kind == REALIGNED_RETRY ? 2 : 1);
      commit(1'b1, 0, -1, swap);
      if (tb_frame != swap) abort_test($sformatf("%s swap of frame %0d done only in frame %0d", where, swap, tb_frame));

      // window of the swap frame
      wait_frame_cycle(swap + 1, 1000);
      slot = (swap + 2) % sink.RING;
      if (sink.map_frame[slot] != swap + 2 || sink.map_aborted[slot] || sink.map_nwin[slot] != 1 ||
          sink.win_kind[slot][0] != RT_RANGING || sink.win_onu[slot][0] != onu || sink.win_start[slot][0] != grant)
        fail($sformatf("%s no ranging window record of ONU %0d at word %0d in map %0d", where, onu, grant, swap + 2));
      if (sb.model.n_windows != windows + 1 || !sb.model.win_out || sb.model.win_onu != onu ||
          sb.model.win_t != swap + 2)
        fail($sformatf("%s model decided %0d windows at the swap, last for ONU %0d in frame %0d", where,
                       sb.model.n_windows - windows, sb.model.win_onu, sb.model.win_t));
      f = swap + 1;

      // A retry pass leaves that window unanswered. Its result early in frame swap + 3 counts one
      // failed attempt of two, after that frame's cutoff, so no window is outstanding there.
      if (kind == REALIGNED_RETRY) begin
        wait_frame_cycle(swap + 3, 2000);
        if (sb.model.win_out || sb.model.attempts[onu] != 1 || sb.model.retry_onu != onu)
          fail($sformatf("%s model has %0d failed attempts of ONU %0d, retry ONU %0d, window outstanding %0d", where,
                         sb.model.attempts[onu], onu, sb.model.retry_onu, sb.model.win_out));
        realigned_context(onu, OST_UNRANGED, -1, where, entry);
        reg_expect(REG_CNT_RANGE_FAIL, range_fail, 32'hFFFF_FFFF, "RANGE_FAIL after the first attempt");
        pop.range_answer[onu] = 1'b1;
        f = swap + 3;
      end
    end
    cancelled = sb.model.n_cancelled;
    windows = sb.model.n_windows;

    // SLIP
    s = frame_start(f) + fcycle;
    if (tb_frame != f || cycle > s - 2000)
      abort_test($sformatf("%s slip for frame %0d cycle %0d set only in frame %0d cycle %0d", where, f,
                           fcycle, tb_frame, tb_fcycle));
    if (sb.model.ref_cutoff() != 1) fail($sformatf("%s CUTOFF %0d in force, expected 1", where, sb.model.ref_cutoff()));
    realigned_strobes(s, twice);
    realigned_slips += twice ? 2 : 1;
    g = f + (twice ? 2 : 1);
    if (tb_frame != g) fail($sformatf("%s frame %0d after the slip, expected %0d", where, tb_frame, g));

    // model at the realigned cutoffs
    if (sb.model.n_windows != windows + decided || sb.model.n_cancelled != cancelled + cancelled_want ||
        sb.model.win_out != kept || (kept && (sb.model.win_t != g + 2 || sb.model.win_disc != disc ||
                                              (!disc && sb.model.win_onu != onu))))
      fail($sformatf("%s model decided %0d windows and cancelled %0d, outstanding %0d for ONU %0d in frame %0d", where,
                     sb.model.n_windows - windows, sb.model.n_cancelled - cancelled, sb.model.win_out,
                     sb.model.win_onu, sb.model.win_t));

    // strobes and read-out measured at the ports
    begin
      int n = realigned_strobe_at.size();
      int first = twice ? n - 2 : n - 1;
      longint edges[$] = realigned_ready_edge.find(c) with (c > s - 8);
      strobe_fcycle = (first >= 1) ? int'(realigned_strobe_at[first] - realigned_strobe_at[first - 1]) : -1;
      if (twice && n >= 2) second_gap = int'(realigned_strobe_at[n - 1] - realigned_strobe_at[n - 2]);
      if (n < 2 || realigned_strobe_at[n - 1] != s + (twice ? 1 : 0) || strobe_fcycle != fcycle ||
          (twice && second_gap != 1))
        fail($sformatf("%s slip strobe in frame cycle %0d, second %0d cycles later, expected %0d and %0d", where,
                       strobe_fcycle, second_gap, fcycle, twice ? 1 : -1));
      if (NOTICE_EN != 0) begin
        if (edges.size() == 2) begin
          ready_from = int'(edges[0] - s);
          ready_cycles = int'(edges[1] - edges[0]);
        end
        if (edges.size() != 2 || ready_from != 1 || ready_cycles != (twice ? 33 : 32))
          fail($sformatf("%s s_ntc_tready low from cycle %0d after the strobe for %0d cycles in %0d edges, expected %s",
                         where, ready_from, ready_cycles, edges.size(), twice ? "1, 33 and 2" : "1, 32 and 2"));
      end
    end

    // MAPS AND RESULT
    // The window of the last realigned cutoff lies in frame g + 2 and its result comes early in
    // frame g + 3, after that frame's cutoff. The cutoff of g + 4 then queues the EqD update for
    // map g + 6, which is delivered in frame g + 4.
    last_map = disc ? g + 5 : g + 6;
    wait_frame_cycle(last_map - 1, 1000);
    unsent = realigned_unsent(g, s, where);
    unsent = {unsent, ", ", realigned_unsent(g + 1, s, where)};
    for (int t = g + 2; t <= last_map; t++) begin
      int records = realigned_windows(t, disc ? RT_DISCOVERY : RT_RANGING, onu, grant, eqd, update, where);
      window_records += records;
      if (records != 0) window_frame = t;
      if (update && !disc) update_frame = t;
    end
    if (window_records != (kept ? 1 : 0) || (kept && window_frame != g + 2))
      fail($sformatf("%s %0d window records in maps %0d to %0d, the last in map %0d, expected %0d in map %0d", where,
                     window_records, g + 2, last_map, window_frame, kept ? 1 : 0, g + 2));

    if (disc) begin
      if (pop.disc_answers_sent - disc_answers != (kept ? 1 : 0) || sb.model.disc_log_word.size() != (kept ? 1 : 0))
        fail($sformatf("%s %0d discovery answers sent and %0d logged by the model, expected %0d", where,
                       pop.disc_answers_sent - disc_answers, sb.model.disc_log_word.size(), kept ? 1 : 0));
      reg_expect(REG_DISC_LOG_LEVEL, kept ? 1 : 0, 32'h3F, "DISC_LOG_LEVEL after the window");
      while (sb.model.disc_log_word.size() != 0) begin
        bit [31:0] want = sb.model.ref_disc_log_read();
        reg_read(REG_DISC_LOG, value);
        if (value != want) fail($sformatf("%s DISC_LOG reads 0x%08h, expected 0x%08h", where, value, want));
      end
      reg_expect(REG_DISC_LOG, 32'h0, 32'hFFFF_FFFF, "DISC_LOG after the read-out");
      pop.disc_answer[onu] = 1'b0;
      if (sb.model.win_out) fail($sformatf("%s model window still outstanding in frame %0d", where, tb_frame));
      flag_expect(FL_RANGED, 1'b0, "RANGED");
    end else begin
      if (update_frame != g + 6) fail($sformatf("%s EqD update in map %0d, expected %0d", where, update_frame, g + 6));
      realigned_context(onu, OST_SERVICE, eqd, where, entry);
      if (sb.model.attempts[onu] != 0 || sb.model.retry_onu >= 0)
        fail($sformatf("%s model keeps %0d failed attempts, retry ONU %0d", where, sb.model.attempts[onu],
                       sb.model.retry_onu));
      flag_expect(FL_RANGED, 1'b1, "RANGED");
    end
    counter_expect(CNT_SLIP, realigned_slips, "SLIP");
    reg_expect(REG_CNT_RANGE_FAIL, range_fail, 32'hFFFF_FFFF, "RANGE_FAIL over the pass");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");
    flag_expect(FL_SLIP, 1'b1, "SLIP");
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    $display("%4d  %-9s  %7d  %5d  %9d  %11d  %10d  %7d  %-22s  %10d  %10d  %5d  %8d", p, name, twice ? 2 : 1, f,
             g, strobe_fcycle, ready_from, ready_cycles, unsent, window_frame, update_frame,
             disc ? -1 : int'(entry[26:24]), disc ? -1 : int'(entry[21:0]));
    reg_write(REG_FLAGS, (1 << FL_RANGED) | (1 << FL_RANGE_FAIL) | (1 << FL_SLIP));
  endtask

  task automatic realigned_start();
    start_up();
    realigned_watch = 1'b1;
    window_config(REALIGNED_EQD_MAX, REALIGNED_RESP, 12000, REALIGNED_SPREAD, 1);
    global_write(REG_CUTOFF, 1);
    pop.meas_on = 1'b1;
    commit_ok();
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    $display("Strobes and read-out are measured at the ports, the read-out from s_ntc_tready (-1 in the min build).");
    $display("%4s  %-9s  %7s  %5s  %9s  %11s  %10s  %7s  %-22s  %10s  %10s  %5s  %8s", "pass", "window", "strobes",
             "frame", "realigned", "slip fcycle", "ready from", "low for", "maps g, g+1 after slip", "window map",
             "EqD in map", "state", "EqD");
  endtask

  task automatic realigned_finish();
    brx.print_summary();
    note($sformatf("%0d maps seen, %0d records and %0d strobes checked by the scoreboard", sink.maps_seen,
                   sb.records_checked, sb.strobes_checked));
    monitor_counters_expect();
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
  endtask

  // A realign at CUTOFF 1 brings the cutoff of its new frame in frame cycle 1, the cycle in
  // which its slip takes effect. That slip belongs to the time before the cutoff, so the
  // ranging or discovery window decided there must stay. At RANGE_RETRY 1 a first window
  // counted as an attempt would fail the ONU at once, and a retry window comes after one
  // failed attempt at RANGE_RETRY 2.
  task automatic test_range_slip_realign();
    realigned_start();
    realigned_pass(0, REALIGNED_FIRST, 1'b0, 20000, 123457);
    realigned_pass(1, REALIGNED_RETRY, 1'b0, 33333, 320000);
    realigned_pass(2, REALIGNED_DISCOVERY, 1'b0, 41000, 77777);
    realigned_pass(3, REALIGNED_FIRST, 1'b0, 4000, 0);
    realigned_finish();
  endtask
