  // 1,024 backlogged allocations on 256 ONUs and the 512-record limit: the map for N+2 must be
  // complete at the framer by the deadline of frame N. Then one report accepted in the last
  // cycle before the cutoff counts in the run, and one accepted at the cutoff waits a frame.
  task automatic test_map_deadline();
    localparam int ONUS = 256;
    localparam int A1 = 1022;
    localparam int A2 = 1023;
    localparam int WINDOW = 12;
    int sf;
    int measure;
    int worst = 0;
    int worst_frame = 0;
    int n;
    bit [31:0] value;

    start_up();
    profile_write(0, prof_make(8, 16, 8, 60, 8, 20));
    for (int p = 1; p < 4; p++) profile_write(p, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    pop.place_onus(sh_teq);
    onus_preset(0, ONUS, 4, 0);
    for (int a = 0; a < 1024; a++) begin
      if (a == A1 || a == A2) sla_set(a, 0, 64 * 300, 1000, 0, a / 4);
      else begin
        sla_set(a, 0, 0, 100000, 1 + pop.rnd() % 255, a / 4);
        pop.saturate(a);
      end
    end
    commit(1'b1, 0, -1, sf);
    measure = service_frame(sf, ONUS) + 8;
    note($sformatf("swap in frame %0d, measuring maps %0d to %0d", sf, measure, measure + WINDOW - 1));
    stats_clear(measure, measure + WINDOW - 1);
    wait_frame(measure + WINDOW - 2);

    // deadline
    $display("map  done in frame  frame cycle  records");
    for (int t = measure; t < measure + WINDOW; t++) begin
      int s = t % sink.RING;
      if (sink.map_frame[s] != t) begin
        fail($sformatf("map %0d not seen", t));
        continue;
      end
      $display("%4d  %13d  %11d  %7d", t, sink.map_done_frame[s], sink.map_done_fcycle[s], sink.map_records[s]);
      if (sink.map_done_frame[s] != t - 2 || sink.map_done_fcycle[s] > 60000)
        fail($sformatf("map %0d complete in frame %0d cycle %0d, target frame %0d cycle 60,000", t,
                       sink.map_done_frame[s], sink.map_done_fcycle[s], t - 2));
      else if (sink.map_done_fcycle[s] > worst) begin
        worst = sink.map_done_fcycle[s];
        worst_frame = t;
      end
    end
    $display("latest map completion at frame cycle %0d (map %0d), target 60,000; most grant records %0d",
             worst, worst_frame, stats_records_max);
    if (stats_records_max != 512) fail($sformatf("no map reached 512 grant records (most %0d)", stats_records_max));
    counter_read(CNT_DEADLINE_MISS, value);
    if (value != 0) fail($sformatf("DEADLINE_MISS %0d", value));

    // report at the cutoff
    n = tb_top.tb_frame + 1;
    watch_clear(A1, A2);
    pop.occ[A1] = 5000;
    pop.occ[A2] = 5000;
    wait_frame_cycle(n, ep_cutoff[epoch_of_run(n)] - 400);
    rpt.directed_add(pop.report_beat(A1, A1 / 4, n, 5000), frame_cycle_abs(n, ep_cutoff[epoch_of_run(n)] - 1));
    rpt.directed_add(pop.report_beat(A2, A2 / 4, n, 5000), frame_cycle_abs(n, ep_cutoff[epoch_of_run(n)]));
    rpt.directed_wait();
    if (!rpt.dir_accepted[0]) fail("report for the last cycle before the cutoff not accepted in that cycle");
    if (!rpt.dir_accepted[1]) fail("report for the cutoff cycle not accepted in that cycle");
    wait_frame(n + 2);
    $display("report in cycle 49,999 of frame %0d: allocation %0d granted %0d words in map %0d",
             n, A1, watch_get(0, n + 2), n + 2);
    $display("report in cycle 50,000 of frame %0d: allocation %0d granted %0d words in map %0d, %0d in map %0d",
             n, A2, watch_get(1, n + 2), n + 2, watch_get(1, n + 3), n + 3);
    if (watch_get(0, n + 2) != 300 && watch_get(0, n + 2) != 308)
      fail($sformatf("report before the cutoff: map %0d grants %0d words, expected 300 (308 if polled)",
                     n + 2, watch_get(0, n + 2)));
    if (watch_get(1, n + 2) != 0 && watch_get(1, n + 2) != 8)
      fail($sformatf("report at the cutoff counted early: map %0d grants %0d words, expected 0 (8 if polled)",
                     n + 2, watch_get(1, n + 2)));
    if (watch_get(1, n + 3) != 300 && watch_get(1, n + 3) != 308)
      fail($sformatf("report at the cutoff: map %0d grants %0d words, expected 300 (308 if polled)", n + 3,
                     watch_get(1, n + 3)));
    brx.print_summary();
  endtask
