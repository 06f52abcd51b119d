  // The second commit changes the tables with CUTOFF and DEADLINE already at their bound, so
  // the frame before its swap frame runs as late as the swap frame and on the old tables. The
  // FIXED grant of allocation 1016 and the pinned burst, which moves at each commit, name the
  // tables of each run.
  localparam int CSW_ONUS = 128;  // eight allocations each
  localparam int CSW_MARK = 1016;
  localparam int CSW_PINNED = 1017;
  localparam int CSW_SIZE = 500;

  bit csw_watch = 1'b0;
  int csw_ready_low[int];  // by frame, first frame cycle with s_ntc_tready low

  always @(posedge clk)
    if (csw_watch && !s_ntc_tready && !csw_ready_low.exists(tb_frame)) csw_ready_low[tb_frame] = tb_fcycle;

  // Tables of map t, 0 before the first swap frame's run, 1 up to the second, 2 after.
  function automatic int csw_tables(int t, int swaps[2]);
    return (t - 2 >= swaps[1]) ? 2 : (t - 2 >= swaps[0]) ? 1 : 0;
  endfunction

  task automatic test_cutoff_swap();
    localparam int SPAN = 6000;
    int offset[3] = '{20000, 40000, 60000};
    int fixed[3] = '{300, 500, 700};
    int abort_lead;
    int deadline_max;
    int cutoff_max;
    int sf;
    int ready;
    int swaps[2];
    int worst;
    int base;
    profile_t profile = prof_make(8, 16, 8, 60, 8, 20);

    start_up();
    for (int p = 0; p < 4; p++) profile_write(p, profile);
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    pop.place_onus(sh_teq);
    onus_preset(0, CSW_ONUS, 8, 0);
    for (int a = 0; a < CSW_MARK; a++) begin
      sla_set(a, 0, 0, 100000, 1 + pop.rnd() % 255, a / 8);
      pop.saturate(a);
    end
    sla_set(CSW_MARK, 64 * fixed[0], 0, 100000, 0, CSW_ONUS - 1);
    sla_set(CSW_PINNED, 0, 0, 100000, 0, CSW_ONUS - 1);
    pin_write(0, offset[0], CSW_SIZE, CSW_PINNED);
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready = service_frame(sf, CSW_ONUS);

    // bounds of the timeline rule
    abort_lead = sh_teq + sh_txlat;
    deadline_max = (2 * (200000 - 1 - abort_lead)) / 3;
    if (deadline_max > 64000) deadline_max = 64000;
    cutoff_max = deadline_max - SPAN;
    note($sformatf("ABORT_LEAD %0d words, largest DEADLINE %0d, largest CUTOFF %0d", abort_lead, deadline_max,
                   cutoff_max));

    // one past each bound
    global_write(REG_CUTOFF, cutoff_max + 1);
    global_write(REG_DEADLINE, deadline_max);
    commit_model_refusal(RSN_TIMELINE, "CUTOFF one past the bound");
    global_write(REG_CUTOFF, cutoff_max);
    global_write(REG_DEADLINE, deadline_max + 1);
    commit_model_refusal(RSN_TIMELINE, "DEADLINE one past the bound");
    if (err_count != 0) return;

    // pinned grants once the owner is in service, and the notice port
    fork
      pinned_fill(ready + 1, ready + 26);
    join_none
    watch_clear(CSW_MARK, CSW_PINNED);
    csw_watch = 1'b1;
    wait_frame(ready + 2);

    // CUTOFF and DEADLINE raised with new tables
    global_write(REG_CUTOFF, cutoff_max);
    global_write(REG_DEADLINE, deadline_max);
    sla_set(CSW_MARK, 64 * fixed[1], 0, 100000, 0, CSW_ONUS - 1);
    pin_write(0, offset[1], CSW_SIZE, CSW_PINNED);
    commit(1'b1, 0, -1, swaps[0]);
    pins_swapped();

    // new tables, CUTOFF and DEADLINE already at their bound
    sla_set(CSW_MARK, 64 * fixed[2], 0, 100000, 0, CSW_ONUS - 1);
    pin_write(0, offset[2], CSW_SIZE, CSW_PINNED);
    for (int a = 0; a < CSW_MARK; a += 4) begin
      sla_t s = sh_sla[a];
      s.weight = (s.weight % 255) + 1;
      sla_write(a, s);
    end
    commit(1'b1, 0, -1, swaps[1]);
    pins_swapped();
    note($sformatf("CUTOFF %0d and DEADLINE %0d from swap frame %0d, new tables in swap frame %0d", cutoff_max,
                   deadline_max, swaps[0], swaps[1]));
    wait_frame(swaps[1] + 2);
    csw_watch = 1'b0;

    // maps against their deadlines
    worst = swap_maps_expect(swaps[0] - 1, swaps[1] + 3, swaps, -1);
    $display("latest map of a swap frame complete at frame cycle %0d, deadline %0d", worst, deadline_max);

    // tables of each run
    $display("map  tables  FIXED grant  pinned words  pinned start");
    for (int t = swaps[0] - 1; t <= swaps[1] + 3; t++) begin
      int k = t % sink.RING;
      int e = csw_tables(t, swaps);
      int start = -1;
      for (int g = 0; g < sink.map_ngrant[k]; g++)
        if (sink.grant_alloc[k][g] == CSW_PINNED && sink.grant_pinned[k][g]) start = sink.grant_start[k][g];
      $display("%4d  %6d  %11d  %12d  %12d", t, e, watch_get(0, t), watch_get(1, t), start);
      if (watch_get(0, t) != fixed[e])
        fail($sformatf("map %0d grants allocation %0d %0d words, the FIXED rate of its tables is %0d", t, CSW_MARK,
                       watch_get(0, t), fixed[e]));
      if (NOTICE_EN != 0 && (watch_get(1, t) != CSW_SIZE || start != offset[e] + prof_overhead(profile)))
        fail($sformatf("map %0d pinned grant of %0d words at word %0d, slot 0 of its tables puts %0d at word %0d", t,
                       watch_get(1, t), start, CSW_SIZE, offset[e] + prof_overhead(profile)));
      if (NOTICE_EN == 0 && start >= 0) fail($sformatf("map %0d holds a pinned grant without the notice queue", t));
    end

    // cutoff cycles, seen as the read-out on the notice port
    if (NOTICE_EN != 0) begin
      if (!csw_ready_low.exists(swaps[0] - 2)) fail($sformatf("s_ntc_tready never low in frame %0d", swaps[0] - 2));
      else begin
        base = csw_ready_low[swaps[0]-2] - 50000;
        for (int f = swaps[0] - 2; f <= swaps[1] + 1; f++) begin
          int want = base + ((f < swaps[0]) ? 50000 : cutoff_max);
          if (!csw_ready_low.exists(f) || csw_ready_low[f] != want)
            fail($sformatf("frame %0d read-out from frame cycle %0d, expected %0d", f,
                           csw_ready_low.exists(f) ? csw_ready_low[f] : -1, want));
        end
        note($sformatf("s_ntc_tready low from frame cycle %0d of frame %0d and %0d of swap frame %0d", csw_ready_low[swaps[1]-1],
                       swaps[1] - 1, csw_ready_low[swaps[1]], swaps[1]));
      end
      counter_expect(CNT_NOTICE_MISS, 0, "NOTICE_MISS");
    end

    if (sb.maps_aborted != 0) fail($sformatf("%0d maps aborted", sb.maps_aborted));
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
  endtask
