  // ONU p is ranged in pass p, with a slip slip_offset[p] cycles after the cutoff that decides
  // its window. Offset 3 comes first, so that the later slips meet an ONU in service. From
  // pass SLIP_FIRST_RETRY on the slip meets the cutoff of a retry window instead.
  localparam int SLIP_PASSES = 8;
  localparam int SLIP_FIRST_RETRY = 4;
  localparam int SLIP_EQD_MAX = 320000;
  localparam int SLIP_RESP = 12;
  int slip_offset[SLIP_PASSES] = '{3, 0, 1, 2, 0, 1, 2, 3};
  int unsigned slip_eqd[SLIP_PASSES] = '{123457, 31, 250000, 320000, 0, 199999, 64, 319999};

  // STROBES AND CUTOFF AT THE PORTS
  // s_ntc_tready falls in the cutoff cycle for the read-out of the notice store, so in the
  // full build it shows the cutoff. The min build holds it high.
  bit slip_watch = 1'b0;
  longint slip_strobe_prev = -1;
  longint slip_strobe_last = -1;
  longint slip_ready_fall = -1;
  bit slip_ready_high = 1'b0;

  always @(negedge clk)
    if (slip_watch) begin
      if (frame_strobe) begin
        slip_strobe_prev = slip_strobe_last;
        slip_strobe_last = cycle;
      end
      if (slip_ready_high && !s_ntc_tready) slip_ready_fall = cycle;
      slip_ready_high = s_ntc_tready;
    end

  // Moves the strobe schedule so that frame tb_frame + 1 starts in cycle s in phase A. Unlike
  // realign_at this works from a frame of any phase, because the swap frame can be one whose
  // successor would be numbered into phase C. The origin frame moves back by 0 to 2 frames,
  // so that word indices only grow across the slip, as the arrival checks require.
  task automatic slip_realign(longint s);
    int origin = tb_origin_frame - ((tb_origin_frame - tb_frame - 1) % 3 + 3) % 3;
    tb_origin = s - (2 * longint'(FRAME_WORDS) * (tb_frame + 1 - origin)) / 3;
    tb_origin_frame = origin;
    tb_next_start = s;
  endtask

  task automatic slip_pass(int p);
    bit retry = p >= SLIP_FIRST_RETRY;
    int k = slip_offset[p];
    int b = prof_overhead(sh_prof[0]) + 8;
    int ew = (SLIP_EQD_MAX + 31) / 32;
    int grant = FRAME_WORDS - (ew + SLIP_RESP + b) + ew;
    longint unsigned windows = sb.model.n_windows;
    longint unsigned cancelled = sb.model.n_cancelled;
    int mismatches = sb.errors;
    string where = $sformatf("offset %0d, ONU %0d%s:", k, p, retry ? ", retry" : "");
    bit [31:0] range_fail;
    int swap;
    int f;
    int cutoff;
    int slot;
    int strobe_fcycle;
    int ready_fcycle = -1;
    int window_frame = -1;
    int window_records = 0;
    int update_frame = -1;
    longint start;
    longint s;
    bit [127:0] entry;
    string dropped;

    // ONU p enters MODE 1 at the swap, so the cutoff of the swap frame decides its window
    onu_delay(p, slip_eqd[p]);
    onus_ranging(p, 1, 1, 0);
    sla_set(p, 64 * 50, 64 * 300, 20000, 8, p);
    pop.load[p] = 64 * 200;
    pop.range_answer[p] = !retry;
    reg_write(REG_RANGE_RETRY, retry ? 2 : 1);
    commit(1'b1, 0, -1, swap);
    reg_read(REG_CNT_RANGE_FAIL, range_fail);
    cutoff = cutoff_now();
    if (tb_frame != swap || tb_fcycle > cutoff - 1000)
      abort_test($sformatf("%s swap of frame %0d done only in frame %0d cycle %0d", where, swap, tb_frame,
                           tb_fcycle));
    f = swap;

    // FIRST ATTEMPT OF A RETRY PASS
    // The ONU leaves its first window in map f + 2 unanswered. Its result, early in frame
    // f + 3, counts one failed attempt of two, so the cutoff of frame f + 3 decides a retry.
    if (retry) begin
      wait_frame_cycle(swap + 3, 2000);
      slot = (swap + 2) % sink.RING;
      if (sink.map_frame[slot] != swap + 2 || sink.map_aborted[slot] || sink.map_nwin[slot] != 1 ||
          sink.win_kind[slot][0] != RT_RANGING || sink.win_onu[slot][0] != p || sink.win_start[slot][0] != grant)
        fail($sformatf("%s no ranging window record of ONU %0d at word %0d in map %0d", where, p, grant, swap + 2));
      if (sb.model.n_windows != windows + 1 || sb.model.win_out || sb.model.attempts[p] != 1 ||
          sb.model.retry_onu != p)
        fail($sformatf("%s model decided %0d windows, %0d failed attempts of ONU %0d, retry ONU %0d", where,
                       sb.model.n_windows - windows, sb.model.attempts[p], p, sb.model.retry_onu));
      table_read(TBL_OCTX, p, entry);
      if (entry[26:24] != OST_UNRANGED)
        fail($sformatf("%s context state %0d after the unanswered window, expected %0d", where, entry[26:24],
                       OST_UNRANGED));
      reg_expect(REG_CNT_RANGE_FAIL, range_fail, 32'hFFFF_FFFF, "RANGE_FAIL after the first attempt");
      flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");
      flag_expect(FL_RANGED, 1'b0, "RANGED");
      pop.range_answer[p] = 1'b1;
      f = swap + 3;
      cutoff = cutoff_now();
      windows = sb.model.n_windows;
      cancelled = sb.model.n_cancelled;
      if (tb_frame != f || tb_fcycle > cutoff - 1000)
        abort_test($sformatf("%s first attempt checked only in frame %0d cycle %0d", where, tb_frame, tb_fcycle));
    end

    // SLIP
    // The scoreboard acts on the strobe in the next cycle, so the checks wait a few more.
    start = frame_start(f);
    s = start + cutoff + k;
    sink.discarded_through = f + 2;
    slip_realign(s);
    wait_cycles(s + 8 - cycle);
    brx.clear();
    sink.last_frame = -1;

    // The model decided the window of ONU p for frame f + 2 at the cutoff and cancelled it.
    if (sb.model.n_windows != windows + 1 || sb.model.n_cancelled != cancelled + 1 || sb.model.win_out ||
        sb.model.win_onu != p || sb.model.win_t != f + 2)
      fail($sformatf("%s model decided %0d windows and cancelled %0d, last for ONU %0d in frame %0d", where,
                     sb.model.n_windows - windows, sb.model.n_cancelled - cancelled, sb.model.win_onu,
                     sb.model.win_t));

    // offset of the slip measured at the ports
    strobe_fcycle = int'(slip_strobe_last - slip_strobe_prev);
    if (slip_strobe_last != s || slip_strobe_prev != start || strobe_fcycle != cutoff + k)
      fail($sformatf("%s slip strobe in frame cycle %0d, expected %0d", where, strobe_fcycle, cutoff + k));
    if (NOTICE_EN != 0) begin
      ready_fcycle = int'(slip_ready_fall - slip_strobe_prev);
      if (ready_fcycle != cutoff || slip_strobe_last - slip_ready_fall != k)
        fail($sformatf("%s s_ntc_tready fell in frame cycle %0d, %0d cycles before the slip, expected %0d and %0d",
                       where, ready_fcycle, slip_strobe_last - slip_ready_fall, cutoff, k));
    end

    // RANGING AFTER THE SLIP
    // A new window is decided at the cutoff of frame f + 1 for frame f + 3. Its result comes
    // early in frame f + 4, and the EqD update goes out in the map of frame f + 6, delivered
    // before the deadline of frame f + 4.
    wait_frame_cycle(f + 5, 1000);
    slot = (f + 2) % sink.RING;
    if (sink.map_frame[slot] != f + 2) dropped = "no map";
    else if (sink.map_aborted[slot] && sink.map_records[slot] == 0) dropped = "aborted, empty";
    else begin
      dropped = "sent";
      fail($sformatf("%s map %0d of the discarded frame sent with %0d records", where, f + 2, sink.map_records[slot]));
    end
    for (int t = f + 2; t <= f + 6; t++) begin
      slot = t % sink.RING;
      if (sink.map_frame[slot] != t || sink.map_aborted[slot]) continue;
      for (int w = 0; w < sink.map_nwin[slot]; w++) begin
        window_records++;
        window_frame = t;
        if (sink.win_kind[slot][w] != RT_RANGING || sink.win_onu[slot][w] != p || sink.win_start[slot][w] != grant)
          fail($sformatf("%s map %0d window record of kind %0d for ONU %0d at word %0d, expected ranging at %0d",
                         where, t, sink.win_kind[slot][w], sink.win_onu[slot][w], sink.win_start[slot][w], grant));
      end
      for (int i = 0; i < sink.map_neqd[slot]; i++)
        if (sink.eqd_onu[slot][i] == p && sink.eqd_value[slot][i] == slip_eqd[p]) update_frame = t;
    end
    if (window_records != 1 || window_frame != f + 3)
      fail($sformatf("%s %0d window records in maps %0d to %0d, the last in map %0d, expected one in map %0d", where,
                     window_records, f + 2, f + 6, window_frame, f + 3));
    if (update_frame != f + 6)
      fail($sformatf("%s EqD update in map %0d, expected %0d", where, update_frame, f + 6));

    table_read(TBL_OCTX, p, entry);
    if (entry[26:24] != OST_SERVICE || entry[21:0] != slip_eqd[p])
      fail($sformatf("%s context state %0d EqD %0d in frame %0d, expected state %0d EqD %0d", where, entry[26:24],
                     entry[21:0], f + 5, OST_SERVICE, slip_eqd[p]));
    onu_ctx_expect(p);
    counter_expect(CNT_SLIP, p + 1, "SLIP");
    reg_expect(REG_CNT_RANGE_FAIL, range_fail, 32'hFFFF_FFFF, "RANGE_FAIL over the pass");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");
    flag_expect(FL_RANGED, 1'b1, "RANGED");
    flag_expect(FL_SLIP, 1'b1, "SLIP");
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    $display("%6d  %3d  %-6s  %5d  %12d  %11d  %-15s  %10d  %10d  %5d  %8d", k, p, retry ? "retry" : "first", f,
             strobe_fcycle, ready_fcycle, dropped, window_frame, update_frame, entry[26:24], entry[21:0]);
    reg_write(REG_FLAGS, (1 << FL_RANGED) | (1 << FL_RANGE_FAIL) | (1 << FL_SLIP));
  endtask

  // A slip 0 to 3 cycles after the cutoff that decides a ranging window. The slip cancels the
  // window (Discovery and ranging), so the ONU waits and is ranged by the next cutoff's window,
  // and no attempt counts. RANGE_RETRY is 1 for a first window, so an attempt counted for the
  // cancelled window would fail the ONU's ranging at once. A retry window comes after one
  // failed attempt at RANGE_RETRY 2, with the same outcome for a counted attempt.
  task automatic test_range_slip();
    start_up();
    slip_watch = 1'b1;
    window_config(SLIP_EQD_MAX, SLIP_RESP, 12000, 0, 1);
    pop.meas_on = 1'b1;
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    $display("Frame cycles are measured at the ports, the cutoff from the fall of s_ntc_tready (-1 in the min build).");
    $display(
      "offset  ONU  window  frame  slip strobe  cutoff seen  discarded map    window map  EqD in map  state       EqD");
    for (int p = 0; p < SLIP_PASSES; p++) slip_pass(p);

    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    monitor_counters_expect();
    brx.print_summary();
    note($sformatf("%0d maps seen, %0d records and %0d strobes checked by the scoreboard", sink.maps_seen,
                   sb.records_checked, sb.strobes_checked));
  endtask
