  // CUTOFF INSIDE A REPORT DRAIN
  // Outside a run the report FIFO empties as fast as the port fills it, so reports pile up
  // before a cutoff only while a run holds the FIFO. A first slip during the run of frame g
  // keeps the realigned cutoff A behind 512 waiting reports, whose drain starts when that run
  // ends. A second slip is aimed at that drain from the first report the port takes again, and
  // with CUTOFF 0 or 1 the realigned cutoff B comes in the cycle of its slip. The run of A must
  // then be discarded and the kept cutoff B must plan frame g + 4 alone.
  localparam int DRAIN_FLOOD = 2400;
  localparam int DRAIN_GAP = 200;  // cycles without a taken report that only a run explains
  localparam int DRAIN_MARGIN = 8;  // cycles from a free FIFO entry to TREADY
  int drain_first_1[4] = '{1000, 1500, 2100, 2400};
  int drain_second_1[4] = '{4, 150, 450, 700};
  int drain_first_0[3] = '{1100, 2300, 1400};
  int drain_second_0[3] = '{8, 500, 700};

  bit drain_watch = 1'b0;
  longint drain_watch_from;
  longint drain_taken[$];  // cycles of the reports taken while watched
  longint drain_idle_first;  // first cycle without TVALID while watched
  bit drain_maps_on = 1'b0;
  int drain_headers[int];  // map headers by frame
  longint drain_header_cycle[int];
  int drain_header_frame[int];
  int drain_header_fcycle[int];
  int drain_slips = 0;
  int drain_hits = 0;
  int drain_passes = 0;

  always @(posedge clk) begin
    if (drain_watch) begin
      if (s_rpt_tvalid && s_rpt_tready) drain_taken.push_back(cycle);
      if (!s_rpt_tvalid && drain_idle_first < 0 && cycle > drain_watch_from) drain_idle_first = cycle;
    end
    if (drain_maps_on && !rst && m_map_tvalid && m_map_tready && m_map_tdata[63:60] == RT_HEADER)
      drain_header(m_map_tdata[31:0]);
  end

  // The strobe errors of a failing pass fill the first 40 messages, so the test's own stay visible.
  function automatic void drain_fail(string msg);
    if (err_count >= 40) $display("[cycle %0d frame %0d.%0d] ERROR %s", cycle, tb_frame, tb_fcycle, msg);
    fail(msg);
  endfunction

  function automatic void drain_header(int t);
    if (!drain_headers.exists(t)) drain_headers[t] = 0;
    drain_headers[t]++;
    drain_header_cycle[t] = cycle;
    drain_header_frame[t] = tb_frame;
    drain_header_fcycle[t] = tb_fcycle;
    if (drain_headers[t] > 1) drain_fail($sformatf("second map header for frame %0d", t));
  endfunction

  // First report taken after cycle c, or -1.
  function automatic longint drain_taken_after(longint c);
    foreach (drain_taken[i]) if (drain_taken[i] > c) return drain_taken[i];
    return -1;
  endfunction

  // Last report of the unbroken stretch of taken reports from cycle c, before the first pause
  // of DRAIN_GAP cycles or more, and the count taken in it.
  function automatic longint drain_stretch_end(longint c, output int taken);
    longint last = c;
    taken = 0;
    foreach (drain_taken[i]) begin
      if (drain_taken[i] < c) continue;
      if (drain_taken[i] - last >= DRAIN_GAP) break;
      last = drain_taken[i];
      taken++;
    end
    return last;
  endfunction

  // Map t is planned in frame t - 2, so its header must come in that frame.
  function automatic void drain_map_frame_expect(string where, int t);
    longint at;
    if (!drain_headers.exists(t)) return;
    at = drain_header_cycle[t];
    if (at < frame_start(t - 2) || at >= frame_start(t - 1))
      drain_fail($sformatf("%s: header of map %0d in frame %0d cycle %0d, expected in frame %0d", where, t,
                     drain_header_frame[t], drain_header_fcycle[t], t - 2));
  endfunction

  function automatic string drain_map(int t);
    int k = t % sink.RING;
    if (!drain_headers.exists(t)) return "no map";
    if (sink.map_frame[k] != t) return "header only";
    if (sink.map_aborted[k]) return $sformatf("aborted, %0d records", sink.map_records[k]);
    return $sformatf("%0d grants", sink.map_ngrant[k]);
  endfunction

  task automatic drain_at(int first, int second);
    int g;
    int mismatches;
    int taken_a;
    int taken_b;
    longint base;
    longint s1;
    longint s2;
    longint before_a;
    longint drain_start;
    longint drain_end;
    longint run_a_end;
    longint run_b_end;
    bit started_p;
    bit started_a;
    bit hit;

    // slip in mid-frame
    wait_frame_mod3(0);
    sink.discarded_through = tb_frame + 2;
    cut_slip(frame_start(tb_frame) + 30000, tb_frame + 2, started_p);
    drain_slips++;
    wait_frame_mod3(2);
    mismatches = sb.errors;

    // reports from the cutoff of frame g on wait behind its run and fill the FIFO
    g = tb_frame + 1;
    base = frame_start(g);
    wait_cycles(base + 2 - cycle);
    drain_taken.delete();
    drain_idle_first = -1;
    drain_watch_from = cycle + 3;
    drain_watch = 1'b1;
    rpt.gap_percent = 0;
    for (int i = 0; i < DRAIN_FLOOD; i++) begin
      int a = (i * 37 + g) % 1024;
      rpt.push(pop.report_beat(a, a / 4, g, 64 * (pop.rnd() % 4000)));
    end

    // first slip during that run, so cutoff A is kept
    s1 = base + first;
    sink.discarded_through = g + 3;
    cut_slip(s1, g + 2, started_p);
    drain_slips++;
    before_a = -1;
    foreach (drain_taken[i]) if (drain_taken[i] <= s1 + 1) before_a = drain_taken[i];
    if (before_a < 0 || s1 + 1 - before_a < DRAIN_GAP)
      drain_fail($sformatf("pass %0d/%0d: a report was taken %0d cycles before cutoff A, so the FIFO was not held full by a run",
                     first, second, s1 + 1 - before_a));

    // second slip, counted from the first report taken once the run ends
    while (drain_taken.size() == 0 || drain_taken[$] <= s1 + 1) begin
      @(posedge clk);
      if (cycle > s1 + 30000) break;
    end
    drain_start = drain_taken_after(s1 + 1);
    if (drain_start < 0) begin
      drain_fail($sformatf("pass %0d/%0d: no report taken in 30,000 cycles after cutoff A", first, second));
      drain_watch = 1'b0;
      return;
    end
    s2 = drain_start + second;
    cut_slip(s2, g + 3, started_a);
    drain_slips++;

    // maps of the kept cutoff B and of the two runs after it
    wait_frame_cycle(g + 4, 20000);
    drain_watch = 1'b0;
    rpt.gap_percent = 30;

    // The drain of A ends with its last report before the pause of run A. A report taken
    // after the slip inside that stretch left a report of A behind at the slip.
    drain_end = drain_stretch_end(drain_start, taken_a);
    run_a_end = drain_taken_after(drain_end);
    run_b_end = drain_taken_after(drain_stretch_end(run_a_end, taken_b));
    hit = s2 + 1 > drain_start && drain_end >= s2 + 1 + DRAIN_MARGIN;
    if (hit) drain_hits++;
    drain_passes++;
    if (run_a_end < 0 || run_b_end < 0)
      drain_fail($sformatf("pass %0d/%0d: the pauses of runs A and B not seen on the report port", first, second));
    else if (drain_idle_first >= 0 && drain_idle_first <= run_b_end)
      drain_fail($sformatf("pass %0d/%0d: the report source ran dry at cycle %0d, before run B ended", first, second,
                     drain_idle_first - base));

    // frame g + 2 lost to the first slip, g + 3 to the second
    cut_unsent_expect(g + 2, started_p);
    cut_unsent_expect(g + 3, started_a);
    if (started_a) drain_fail($sformatf("pass %0d/%0d: map %0d started before the slip that came ahead of its run", first,
                                  second, g + 3));
    for (int t = g + 2; t <= g + 3; t++) begin
      int k = t % sink.RING;
      if (drain_headers.exists(t) && !(sink.map_frame[k] == t && sink.map_aborted[k] && sink.map_records[k] == 0))
        drain_fail($sformatf("pass %0d/%0d: map %0d of a discarded frame sent as %s", first, second, t, drain_map(t)));
    end

    // one whole map for each frame from g + 4 on, in the frame that plans it, g + 4 from the run of B
    for (int t = g + 4; t <= g + 6; t++) begin
      int k = t % sink.RING;
      string where = $sformatf("pass %0d/%0d", first, second);
      if (!drain_headers.exists(t) || sink.map_frame[k] != t || sink.map_aborted[k])
        drain_fail($sformatf("%s: map %0d not delivered after the slips (%s)", where, t, drain_map(t)));
      else if (sink.map_ngrant[k] == 0)
        drain_fail($sformatf("%s: map %0d has no grant", where, t));
      drain_map_frame_expect(where, t);
    end
    if (drain_headers.exists(g + 4) && run_a_end >= 0 && drain_header_cycle[g+4] + DRAIN_MARGIN < run_a_end)
      drain_fail($sformatf("pass %0d/%0d: header of map %0d at cycle %0d, before run A ended at %0d", first, second, g + 4,
                     drain_header_cycle[g+4] - base, run_a_end - base));
    foreach (drain_headers[t])
      if (drain_header_cycle[t] > s1 && (t < g + 2 || t > g + 6))
        drain_fail($sformatf("pass %0d/%0d: header of map %0d after the first slip, expected maps %0d to %0d", first,
                       second, t, g + 2, g + 6));
    if (sb.errors != mismatches)
      drain_fail($sformatf("pass %0d/%0d: %0d scoreboard mismatches", first, second, sb.errors - mismatches));

    // Every report must have been taken long before. The ones left would be dropped by tag, so
    // they are taken off the source.
    if (rpt.level != 0 || s_rpt_tvalid) begin
      drain_fail($sformatf("pass %0d/%0d: %0d reports still wait at the port in frame %0d", first, second,
                     rpt.level + s_rpt_tvalid, g + 4));
      rpt.clear();
    end

    $display("%5d  %6d  %6d  %7d  %7d  %6d  %5d  %-4s  %-20s  %-20s  %-12s  %s", g, first, second,
             drain_start - base, taken_a, drain_end - drain_start, s2 + 1 - drain_start, hit ? "yes" : "no",
             drain_map(g + 2), drain_map(g + 3), drain_map(g + 4),
             drain_headers.exists(g + 4) ?
                 $sformatf("g+%0d.%0d", drain_header_frame[g+4] - g, drain_header_fcycle[g+4]) : "none");
  endtask

  task automatic drain_title(int cutoff);
    $display("CUTOFF %0d. Cycles from word 0 of frame g, the drain of A from its first taken report.", cutoff);
    $display("frame  slip 1  offset  drain A  reports  length  slip  hit   map g+2               map g+3               map g+4       header of g+4");
  endtask

  task automatic test_cutoff_drain();
    int sf;
    longint sent;
    longint model_taken;
    longint model_dropped;

    cut_start(1, 60000);
    drain_maps_on = 1'b1;
    sent = rpt.sent;
    model_taken = sb.model.count.rpt_accepted;
    model_dropped = sb.model.count.rpt_drop[pk_ref_pkg::REF_DROP_TAG];

    drain_title(1);
    foreach (drain_first_1[i]) drain_at(drain_first_1[i], drain_second_1[i]);

    global_write(REG_CUTOFF, 0);
    commit(1'b1, 0, -1, sf);
    wait_frame(sf + 1);
    drain_title(0);
    foreach (drain_first_0[i]) drain_at(drain_first_0[i], drain_second_0[i]);

    wait_frame(tb_frame + 2);
    counter_expect(CNT_SLIP, drain_slips, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    model_taken = sb.model.count.rpt_accepted - model_taken;
    model_dropped = sb.model.count.rpt_drop[pk_ref_pkg::REF_DROP_TAG] - model_dropped;
    if (model_taken + model_dropped != rpt.sent - sent)
      drain_fail($sformatf("the model applied %0d and dropped %0d of the %0d reports the port took", model_taken,
                     model_dropped, rpt.sent - sent));
    counter_expect(CNT_RPT_ACCEPTED, model_taken, "RPT_ACCEPTED");
    counter_expect(CNT_RPT_DROP_TAG, model_dropped, "RPT_DROP_TAG");
    note($sformatf("%0d of %0d passes put cutoff B inside the drain of A, %0d maps seen, %0d records checked",
                   drain_hits, drain_passes, sink.maps_seen, sb.records_checked));
    if (drain_hits == 0) drain_fail("no pass put cutoff B inside the drain of A, so the case was not made");
  endtask
