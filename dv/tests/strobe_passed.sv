  // First alignments after rst with receiver strobes queued on both sides of the strobe cycle.
  // A slip discards every planned frame, so only the first alignment of a planned free run
  // keeps strobes whose words the new count passes. Each segment resets the block, commits
  // three silent ONUs with fixed grants in the free run and aligns frame F + 1 late in frame F,
  // after the map of F + 2 went out. The bursts of every map are laid out so that
  //
  // - ONU 0 starts at word 0 and its reset (or lock open) strobe falls on the word of the
  //   realign cycle, word 1 after a lane 1 strobe and word 2 after lane 0;
  // - ONU 1 and ONU 2 end the frame at PASSED_END, and ONU 2's lock close falls on the same
  //   word of the next frame.
  //
  // The strobe comes before the strobes of ONU 1 or of ONU 2 in frame F on the old count, so
  // one or two entries of each kind that the new count has passed lie just ahead of the strobes
  // on the word of the realign cycle. Those must fire there in lane 0, and only the passed
  // ones count in BRX_LATE.
  localparam int PASSED_GP = 32;  // guard 8 plus preamble 24, in every profile
  localparam int PASSED_OVH = 56;  // with a delimiter of 24
  localparam int PASSED_MIDDLE = 100;  // FIXED words of ONU 1
  localparam int PASSED_TAIL = 16;  // FIXED words of ONU 2
  localparam int PASSED_LEAD = 60;  // leads and lags away from the realign word
  // The admission sum keeps OVH_MAX words free, and ONU 0 takes the rest.
  localparam int PASSED_END = FRAME_WORDS - PASSED_OVH;
  localparam int PASSED_HEAD = PASSED_END - 3 * PASSED_OVH - PASSED_MIDDLE - PASSED_TAIL;

  longint passed_realign_cycle = -1;
  bit passed_fired[3];
  bit passed_lane[3];
  int passed_on_word = 0;
  longint passed_late = 0;

  always @(posedge clk)
    if (cycle == passed_realign_cycle) begin
      passed_fired = '{brx_reset, brx_lock_open, brx_lock_close};
      passed_lane = '{brx_reset_lane, brx_lock_open_lane, brx_lock_close_lane};
    end

  // Bursts of ONU 0, 1 and 2 in this order, the last one ending at PASSED_END.
  function automatic bit passed_layout(int t);
    int k = t % sink.RING;
    int len[3] = '{PASSED_OVH + PASSED_HEAD, PASSED_OVH + PASSED_MIDDLE, PASSED_OVH + PASSED_TAIL};
    int start = 0;
    if (sink.map_frame[k] != t || sink.map_aborted[k] || sink.map_nburst[k] != 3) return 1'b0;
    for (int b = 0; b < 3; b++) begin
      if (sink.burst_onu[k][b] != b || sink.burst_start[k][b] != start || sink.burst_len[k][b] != len[b])
        return 1'b0;
      start += len[b];
    end
    return start == PASSED_END;
  endfunction

  // One reset, free run and first alignment in the given lane. ONU 0 puts its lock open on
  // the realign word when open_on_word is set, and then its reset lies before it and has
  // passed too. With ahead 2 the strobe comes before every strobe of ONU 1 in frame F, with
  // ahead 1 between its lock open and its lock close.
  task automatic passed_segment(bit lane, bit open_on_word, int ahead);
    int word = lane ? 1 : 2;
    int middle_delim = PASSED_HEAD + PASSED_OVH + PASSED_GP;
    string on_word = open_on_word ? "open" : "reset";
    int want_late[3];
    int sb_late[3];
    int brx_late[3];
    longint sb_late0[3];
    longint brx_late0[3];
    longint checked0;
    longint expected0;
    longint seen0 = 0;
    longint exact0 = 0;
    longint checked;
    longint due;
    longint pending;
    longint seen = 0;
    longint exact = 0;
    int late_total = 0;
    bit [31:0] value;
    int sf;
    int f;
    int old_word;
    longint s;

    dut_reset();
    timebase_free();
    wait_ready();
    checked0 = sb.strobes_checked;
    expected0 = sb.strobes_expected;
    for (int k = 0; k < 3; k++) begin
      sb_late0[k] = sb.strobes_late[k];
      brx_late0[k] = brx.strobes_late[k];
      seen0 += brx.strobes_seen[k];
      exact0 += brx.strobes_exact[k];
    end

    // PROFILES AND ONUS
    reg_write(REG_MISS_LIMIT, 0);
    global_write(REG_POLL, 0);
    if (open_on_word) profile_write(0, prof_make(8, 24, 24, PASSED_LEAD, PASSED_GP - word, PASSED_LEAD));
    else profile_write(0, prof_make(8, 24, 24, PASSED_GP - word, 20, PASSED_LEAD));
    profile_write(1, prof_make(8, 24, 24, PASSED_LEAD, 30, PASSED_LEAD));
    profile_write(2, prof_make(8, 24, 24, PASSED_LEAD, 30,
                               FRAME_WORDS + word - (PASSED_END - PASSED_OVH - PASSED_TAIL + PASSED_GP)));
    profile_write(3, prof_make(8, 24, 24, PASSED_LEAD, 30, PASSED_LEAD));
    pop.place_onus(sh_teq);
    pop.reports_on = 1'b0;
    for (int o = 0; o < 3; o++) begin
      onu_t e;
      e.preset = pop.eqd_req[o];
      e.mode = MODE_PRESET;
      e.prof = o;
      e.first = o;
      e.count = 1;
      onu_write(o, e);
      pop.silent[o] = 1'b1;
    end
    sla_set(0, 64 * PASSED_HEAD, 0, 100000, 0, 0);
    sla_set(1, 64 * PASSED_MIDDLE, 0, 100000, 0, 1);
    sla_set(2, 64 * PASSED_TAIL, 0, 100000, 0, 2);
    commit(1'b1, 0, -1, sf);
    reg_read(REG_TIME_FRAME, value);
    if (value != tb_frame) fail($sformatf("TIME_FRAME reads %0d in frame %0d of the free run", value, tb_frame));

    // Frame F + 1 takes phase A after a lane 0 strobe and phase B after lane 1, which the
    // numbering of the testbench gives by frame number.
    f = sf + 4;
    while (f % 3 != int'(lane)) f++;
    wait_frame_cycle(f, 100);
    if (!passed_layout(f) || !passed_layout(f + 1)) begin
      fail($sformatf("maps %0d and %0d do not have the planned bursts", f, f + 1));
      return;
    end
    old_word = ahead == 2 ? middle_delim - PASSED_LEAD - 40 : middle_delim + PASSED_LEAD - 10;
    s = word_cycle(word_index(f, old_word));
    wait_frame_cycle(f, 62000);
    if (sink.map_frame[(f + 2) % sink.RING] != f + 2 || sink.map_aborted[(f + 2) % sink.RING])
      fail($sformatf("map %0d not delivered before the strobe", f + 2));

    // ALIGNMENT
    // No map goes out and no strobe is due in the last 40 cycles before the strobe, so the
    // testbench takes the new count there.
    wait_cycles(s - 40 - cycle);
    @(negedge clk);
    passed_realign_cycle = s + 1;
    passed_fired = '{0, 0, 0};
    realign_at(s);
    strobe_en = 1'b1;
    brx.realign(s);
    wait_frame_cycle(f + 2, 200);

    // Every strobe of ONU 1 and ONU 2 in frame F after the strobe cycle has passed, and so has
    // the reset of ONU 0 in frame F + 1 when its lock open is on the realign word.
    want_late[0] = ahead + open_on_word;
    want_late[1] = ahead;
    want_late[2] = 1;
    for (int k = 0; k < 3; k++) begin
      sb_late[k] = int'(sb.strobes_late[k] - sb_late0[k]);
      brx_late[k] = int'(brx.strobes_late[k] - brx_late0[k]);
      late_total += sb_late[k];
      seen += brx.strobes_seen[k];
      exact += brx.strobes_exact[k];
      if (sb_late[k] != want_late[k] || brx_late[k] != want_late[k])
        fail($sformatf("%s strobes passed by the alignment: model %0d, testbench %0d, expected %0d",
                       brx.kind_name[k], sb_late[k], brx_late[k], want_late[k]));
    end
    counter_expect(CNT_BRX_LATE, late_total, "BRX_LATE");
    counter_expect(CNT_SLIP, 0, "SLIP");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    flag_expect(FL_BRX_LATE, 1'b1, "BRX_LATE");
    counter_read(CNT_BRX_LATE, value);
    passed_late += value;

    // strobes on the word of the realign cycle
    for (int k = 0; k < 3; k++) begin
      bit want = k == SK_CLOSE || k == (open_on_word ? SK_OPEN : SK_RESET);
      if (passed_fired[k] != want || (want && passed_lane[k] != 1'b0))
        fail($sformatf("%s strobe in the realign cycle %0d: fired %0d lane %0d, expected fired %0d lane 0",
                       brx.kind_name[k], s + 1, passed_fired[k], passed_lane[k], want));
      passed_on_word += passed_fired[k] && want && !passed_lane[k];
    end

    // Every strobe of a delivered map fired and matched the model, or passed, or is still due.
    checked = sb.strobes_checked - checked0;
    due = sb.strobes_expected - expected0;
    pending = sb.expected[0].size() + sb.expected[1].size() + sb.expected[2].size();
    seen -= seen0;
    exact -= exact0;
    if (checked != due - late_total - pending || seen != checked || exact != seen)
      fail($sformatf("%0d strobes checked by the model of %0d due less %0d passed and %0d pending, %0d seen, %0d on their words",
                     checked, due, late_total, pending, seen, exact));
    $display("%4d  %4d  %-5s  %5d  %8d  %5d  %5d  %5d  %8d  %7d", lane, word, on_word, ahead,
             old_word, sb_late[0], sb_late[1], sb_late[2], value, checked);
  endtask

  task automatic test_strobe_passed();
    @(posedge clk);
    sb.free_run = 1'b1;
    $display("lane  word  on    ahead  old word  reset  open   close  BRX_LATE  checked");
    passed_segment(1'b1, 1'b0, 2);
    passed_segment(1'b0, 1'b0, 1);
    passed_segment(1'b1, 1'b1, 1);
    passed_segment(1'b0, 1'b1, 2);
    note($sformatf("%0d strobes fired on the word of a realign cycle, %0d counted in BRX_LATE, %0d strobes checked by the scoreboard",
                   passed_on_word, passed_late, sb.strobes_checked));
    if (passed_on_word != 8) fail($sformatf("%0d strobes fired on the realign word, expected 8", passed_on_word));
  endtask
