  localparam int BURST_ONUS = 8;
  localparam int BURST_SETTLE = 6000;  // frame cycle by which every strobe of the previous frame has fired

  bit burst_counting = 1'b0;
  int burst_strobes[int];  // strobes fired, by the frame of their word
  bit burst_dark[int];  // frames that must fire no strobe
  int burst_slips = 0;
  int burst_failed = 0;
  bit [31:0] burst_late;

  // STROBES BY FRAME
  // A strobe is given to the frame of its word in the current count, which holds for every
  // strobe away from the few cycles in which a slip is being set up.
  function automatic int burst_frame_of(longint c, bit lane);
    return tb_origin_frame + int'(cycle_word(c, lane) / FRAME_WORDS);
  endfunction

  function automatic void burst_count(longint c, bit lane);
    int f = burst_frame_of(c, lane);
    if (!burst_strobes.exists(f)) burst_strobes[f] = 0;
    burst_strobes[f]++;
  endfunction

  always @(posedge clk)
    if (burst_counting && !rst) begin
      if (brx_reset) burst_count(cycle, brx_reset_lane);
      if (brx_lock_open) burst_count(cycle, brx_lock_open_lane);
      if (brx_lock_close) burst_count(cycle, brx_lock_close_lane);
    end

  // Sends the next strobe in cycle s and the given lane as word 0 of frame tb_frame + 1. Unlike
  // realign_at, either lane can start any frame, because the count is moved to an origin of its
  // own. The receiver model drops the strobes of the frames that the slip discards.
  task automatic burst_slip(longint s, bit lane);
    if (s - cycle < 20) fail($sformatf("slip to cycle %0d set up only %0d cycles ahead", s, s - cycle));
    if (lane) begin
      tb_origin_frame = tb_frame;
      tb_origin = s - (2 * longint'(FRAME_WORDS)) / 3;
    end else begin
      tb_origin_frame = tb_frame + 1;
      tb_origin = s;
    end
    tb_next_start = s;
    wait_cycles(s + 2 - cycle);
    brx.clear();
    burst_slips++;
  endtask

  // FRAME CHECKS
  // A frame whose map was delivered whole must fire three strobes for each of its bursts, and a
  // frame in the dark set none.
  function automatic void burst_frame_expect(int t);
    int k = t % sink.RING;
    int seen = burst_strobes.exists(t) ? burst_strobes[t] : 0;
    int want = 0;
    bit dark = burst_dark.exists(t);
    string map = "dark";
    int errors = err_count;

    if (!dark) begin
      if (sink.map_frame[k] != t) map = "missing";
      else if (sink.map_aborted[k]) map = "aborted";
      else begin
        map = "delivered";
        want = 3 * sink.map_nburst[k];
        if (sink.map_nburst[k] != BURST_ONUS)
          fail($sformatf("map %0d has %0d bursts, expected %0d", t, sink.map_nburst[k], BURST_ONUS));
      end
      if (map != "delivered") fail($sformatf("map %0d %s, expected delivered whole", t, map));
    end
    if (seen != want) fail($sformatf("frame %0d fired %0d strobes, its map asks for %0d", t, seen, want));
    if (err_count != errors) burst_failed++;
    $display("%5d  %-9s  %6d  %7d  %8d", t, map, dark ? 0 : sink.map_nburst[k], seen, want);
  endfunction

  task automatic burst_watch(int first, int last);
    for (int t = first; t <= last; t++) begin
      wait_frame_cycle(t + 1, BURST_SETTLE);
      burst_frame_expect(t);
    end
  endtask

  // BRX_LATE
  task automatic burst_late_mark();
    counter_read(CNT_BRX_LATE, burst_late);
    reg_write(REG_FLAGS, 1 << FL_BRX_LATE);
  endtask

  task automatic burst_late_expect(string span);
    counter_expect(CNT_BRX_LATE, burst_late, $sformatf("BRX_LATE %s", span));
    flag_expect(FL_BRX_LATE, 1'b0, $sformatf("BRX_LATE %s", span));
  endtask

  // PASS 1, THREE SLIPS IN ONE FRAME
  // Strobes at frame cycles 100, 500 and 900 of frame 10 in lanes 0, 1 and 0 enter frames 11, 12
  // and 13 by realigns. Map 11 is discarded and frames 12 to 14 get no map, so the maps start
  // again at 15, and the ring slots of frames 10 to 14 come round again in frames 18 to 22.
  task automatic burst_realigns();
    int sf;
    int k;
    int mismatches = sb.errors;
    longint s;

    // Silent ONUs keep the arrival monitor out of the way, and with MISS_LIMIT 0 (a monitor
    // register, not a global of the bank) they stay in service.
    reg_write(REG_MISS_LIMIT, 0);
    global_write(REG_POLL, 0);
    pop.place_onus(sh_teq);
    pop.reports_on = 1'b0;
    for (int o = 0; o < BURST_ONUS; o++) pop.silent[o] = 1'b1;
    onus_preset(0, BURST_ONUS, 2, 0);
    for (int a = 0; a < 2 * BURST_ONUS; a++) sla_set(a, 64 * 300, 0, 1000, 0, a / 2);
    commit(1'b1, 0, -1, sf);
    if (sf != 8) fail($sformatf("commit swapped in frame %0d, expected 8", sf));

    // every ONU in service before the slips
    wait_frame_cycle(9, 62000);
    k = 11 % sink.RING;
    if (sink.map_frame[k] != 11 || sink.map_aborted[k] || sink.map_nburst[k] != BURST_ONUS)
      fail("map 11 not delivered with a burst of every ONU before the slips");
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);

    for (int t = 11; t <= 14; t++) burst_dark[t] = 1'b1;
    wait_frame(10);
    burst_counting = 1'b1;
    wait_frame_cycle(10, 50);
    s = frame_start(10) + 100;
    burst_slip(s, 1'b0);
    burst_slip(s + 400, 1'b1);
    burst_slip(s + 800, 1'b0);
    sink.last_frame = -1;
    if (tb_frame != 13) fail($sformatf("frame %0d after the third slip, expected 13", tb_frame));

    $display("frame  map        bursts  strobes  expected");
    fork
      burst_watch(11, 22);
      begin
        wait_frame_cycle(13, 3000);
        burst_late_mark();
        note($sformatf("BRX_LATE %0d after the slips", burst_late));
      end
    join
    burst_late_expect("frames 13 to 23");
    counter_expect(CNT_SLIP, 3, "SLIP");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    if (sb.errors != mismatches) fail($sformatf("pass 1: %0d scoreboard mismatches", sb.errors - mismatches));
  endtask

  // One slip with BRX_LATE read before it and again once the next frame's strobes are due.
  task automatic burst_event(longint s, bit lane, string what);
    if (s - 3000 > cycle) wait_cycles(s - 3000 - cycle);
    burst_late_expect($sformatf("before the %s", what));
    wait_cycles(s - 200 - cycle);
    burst_slip(s, lane);
    note($sformatf("%s, lane %0d", what, lane));
    wait_cycles(BURST_SETTLE);
    burst_late_mark();
  endtask

  // BRX_LATE, SLIP and the scoreboard over a pass
  task automatic burst_pass_end(string pass, string span, int slips, int mismatches);
    burst_late_expect(span);
    counter_expect(CNT_SLIP, burst_slips - slips, "SLIP");
    if (sb.errors != mismatches) fail($sformatf("%s: %0d scoreboard mismatches", pass, sb.errors - mismatches));
  endtask

  // PASS 2, A HELD MAP AND SLIPS ON A FRAME STEP
  // A slot left behind is harmless once the map four frames on opens in it, so each event here
  // is followed by a slip before the cutoff that would plan that map.
  //
  // - The framer holds a record of map p into frame p + 2, up to frame cycle 20,000, ahead of the
  //   cutoff that bounds a hold. Map p is aborted and maps p + 1 and p + 2 are sent dead. A slip at
  //   frame cycle 30,000 of p + 2 then discards map p + 3 and leaves p + 4 without a map.
  // - A strobe in the other lane in the flywheel's word 0 cycle of p + 4 discards map p + 5.
  // - A strobe in the cycle before the flywheel's word 0 of p + 13 takes effect in the cycle of
  //   the frame step and discards maps p + 13 and p + 14. A slip at frame cycle 30,000 of p + 14
  //   discards map p + 15 and leaves p + 16 without a map.
  //
  // The slots of p, p + 3, p + 4 and p + 12 come round again in p + 8, p + 11, p + 12 and p + 20.
  task automatic burst_held_and_stepped();
    int p = tb_frame + 2;
    int k = p % sink.RING;
    int mismatches = sb.errors;
    int slips = burst_slips;

    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    burst_late_mark();
    for (int t = p; t <= p + 5; t++) burst_dark[t] = 1'b1;
    for (int t = p + 13; t <= p + 16; t++) burst_dark[t] = 1'b1;
    sink.hold_frame = p;
    sink.hold_after_beats = 2;
    sink.hold_release = frame_start(p + 2) + 20000;
    note($sformatf("map %0d held after 2 records until frame %0d cycle 20000", p, p + 2));

    fork
      burst_watch(p, p + 20);
      begin
        wait_frame_cycle(p + 2, 100);
        if (!(sink.in_map && sink.frame == p)) fail($sformatf("map %0d not held at the start of frame %0d", p, p + 2));
        wait_frame_cycle(p + 2, 25000);
        if (sink.map_frame[k] != p || !sink.map_aborted[k]) fail($sformatf("held map %0d not closed with the abort mark", p));
        burst_event(frame_start(p + 2) + 30000, 1'b1, "slip after the release");
        sink.last_frame = -1;
        burst_event(frame_start(p + 4), !frame_lane(p + 4), $sformatf("slip in the cycle of word 0 of frame %0d", p + 4));
        burst_event(frame_start(p + 13) - 1, frame_lane(p + 13),
                    $sformatf("slip in the cycle before word 0 of frame %0d", p + 13));
        burst_event(frame_start(p + 14) + 30000, 1'b0, $sformatf("slip in frame %0d", p + 14));
        sink.last_frame = -1;
      end
    join
    burst_pass_end("pass 2", $sformatf("frames %0d to %0d", p + 15, p + 21), slips, mismatches);
  endtask

  // PASS 3, SLIPS WHILE A MAP IS HELD
  // The framer holds a record of map p, and six strobes 40 cycles apart from frame cycle 30,000 of
  // p + 1, before its cutoff, take the frame number to p + 7. Maps p + 1 and p + 2 wait behind map
  // p with the tags of frames p + 9 and p + 10, and the receiver seeks p + 9 after the last slip.
  // The framer takes the record 2,000 cycles later, well before the cutoff of p + 7. Frames p to
  // p + 8 get no strobe, and the maps from p + 9 on are delivered whole.
  task automatic burst_held_slips();
    int p = tb_frame + 2;
    int mismatches = sb.errors;
    int slips = burst_slips;
    longint s;

    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    burst_late_mark();
    for (int t = p; t <= p + 8; t++) burst_dark[t] = 1'b1;
    sink.hold_frame = p;
    sink.hold_after_beats = 2;
    sink.hold_release = frame_start(p + 3);
    note($sformatf("map %0d held after 2 records through six slips", p));

    fork
      burst_watch(p, p + 12);
      begin
        wait_frame_cycle(p + 1, 29000);
        if (!(sink.in_map && sink.frame == p)) fail($sformatf("map %0d not held in frame %0d", p, p + 1));
        s = frame_start(p + 1) + 30000;
        for (int k = 0; k < 6; k++) burst_slip(s + 40 * k, k % 2);
        if (tb_frame != p + 7) fail($sformatf("frame %0d after the sixth slip, expected %0d", tb_frame, p + 7));
        sink.hold_until = cycle + 2000;
        wait_cycles(2000 + BURST_SETTLE);
        if (sink.in_map) fail($sformatf("map %0d still at the framer after its release", sink.frame));
        sink.last_frame = -1;
        burst_late_mark();
      end
    join
    burst_pass_end("pass 3", $sformatf("frames %0d to %0d", p + 7, p + 13), slips, mismatches);
  endtask

  task automatic test_slip_burst();
    start_up();
    burst_realigns();
    burst_held_and_stepped();
    burst_held_slips();

    brx.print_summary();
    for (int k = 0; k < 3; k++)
      if (brx.strobes_exact[k] != brx.strobes_seen[k] || brx.strobes_missing[k] != 0 || brx.strobes_unexpected[k] != 0)
        fail($sformatf("%s strobes off their words, missing or unexpected", brx.kind_name[k]));
    if (burst_failed != 0) fail($sformatf("%0d frames with strobes or maps other than expected", burst_failed));
    note($sformatf("%0d slips, %0d maps seen, %0d strobes checked by the scoreboard", burst_slips, sink.maps_seen,
                   sb.strobes_checked));
  endtask
