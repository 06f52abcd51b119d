  localparam int LOAD_CASES = 13;
  localparam int LOAD_HOLD = 2048;  // cycles of the swap hold
  localparam int LOAD_IN_HOLD = 0;  // one slip inside the hold
  localparam int LOAD_EARLY = 1;  // the swap frame entered by a strobe before its word 0
  localparam int LOAD_TWICE = 2;  // two slips inside the hold
  localparam int LOAD_SECOND = 1000;  // second slip of LOAD_TWICE, cycles into the swap frame
  localparam int LOAD_CHAIN = 10000;  // frame cycle of the slips that shorten the frames between swaps
  localparam int LOAD_SETTLE = 8000;  // cycles from a cutoff by which its map has been delivered
  localparam int LOAD_ONU = 5;
  localparam int LOAD_BEFORE = 10;  // reported in the cycle before the cutoff
  localparam int LOAD_AT = 11;  // reported in the cutoff cycle
  localparam int LOAD_QUEUE = 300;  // words in each probe report
  int load_kind[LOAD_CASES] = '{LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD,
                                LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_IN_HOLD, LOAD_EARLY,
                                LOAD_TWICE};
  int load_cutoff[LOAD_CASES] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1500, 0, 1};
  // cycles into the swap frame, or before its word 0 for LOAD_EARLY
  int load_delay[LOAD_CASES] = '{1, 1, 2, 2, 100, 100, 1000, 1000, 2040, 2040, 1000, 300, 300};

  int load_slips = 0;
  int load_failed = 0;
  bit load_done;
  bit load_taken;

  // READY AND MAP HEADERS AT THE PORTS
  bit load_watch = 1'b0;
  bit load_ready = 1'b1;
  longint load_ready_edge[$];  // cycles in which s_ntc_tready changes
  int load_headers[int];  // map headers by frame

  always @(negedge clk)
    if (load_watch) begin
      if (s_ntc_tready != load_ready) load_ready_edge.push_back(cycle);
      load_ready = s_ntc_tready;
    end

  function automatic void load_header(int t);
    load_headers[t] = load_headers.exists(t) ? load_headers[t] + 1 : 1;
  endfunction

  always @(posedge clk)
    if (load_watch && !rst && m_map_tvalid && m_map_tready && m_map_tdata[63:60] == RT_HEADER)
      load_header(m_map_tdata[31:0]);

  // POPULATION
  // The ONUs and pinned slots of notice_population, and ONU 5 with two idle allocations whose
  // reports show at the map port which run counted them. Polling is off, so an idle allocation
  // is granted nothing.
  task automatic load_population(output int ready_frame);
    int sf;
    pop.place_onus(sh_teq);
    for (int o = 0; o <= LOAD_ONU; o++) onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 0, 2 * o, 2});
    for (int o = 0; o < LOAD_ONU; o++) begin
      sla_set(2 * o, 0, 64 * 200, 100000, 8, o);
      pop.saturate(2 * o);
      sla_set(2 * o + 1, 0, 0, 100000, 0, o);
    end
    sla_set(LOAD_BEFORE, 0, 64 * 400, 100000, 0, LOAD_ONU);
    sla_set(LOAD_AT, 0, 64 * 400, 100000, 0, LOAD_ONU);
    pin_write(0, 10000, NTC_SMALL_SIZE, 1);
    pin_write(1, 30000, NTC_SMALL_SIZE, 3);
    pin_write(2, 50000, NTC_SMALL_SIZE, 5);
    pin_write(3, 99000 - 128 - NTC_SMALL_SIZE, NTC_SMALL_SIZE, 7);
    pin_write(4, 70000, 300, 0);
    global_write(REG_POLL, 0);
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready_frame = service_frame(sf, LOAD_ONU + 1);
  endtask

  // Slot k mod 5 moves to the head of the OFFSET order, and the slot there takes its place.
  task automatic load_pins(int k);
    int moved = k % 5;
    int head = 0;
    int offset;
    for (int s = 1; s < 5; s++) if (pin_offset[s] < pin_offset[head]) head = s;
    if (head == moved) moved = (moved + 1) % 5;
    offset = pin_offset[head];
    pin_write(head, pin_offset[moved], pin_size[head], pin_alloc[head]);
    pin_write(moved, offset, pin_size[moved], pin_alloc[moved]);
  endtask

  // SLIPS
  // Sends the next strobe in cycle s as word 0 of frame tb_frame + 1, in phase A.
  task automatic load_move(longint s);
    if (s <= cycle) abort_test($sformatf("slip to cycle %0d set up only at cycle %0d", s, cycle));
    slip_realign(s);
    while (cycle < s) @(negedge clk);
    if (!frame_strobe) fail($sformatf("no strobe in cycle %0d", s));
    while (cycle < s + 2) @(posedge clk);
    brx.clear();
    sink.last_frame = -1;
    load_slips++;
  endtask

  // The receiver model keeps expecting the strobes of a discarded frame until it is cleared,
  // two cycles after the slip, so a slip between swaps is moved clear of any strobe due there.
  function automatic longint load_quiet_cycle(longint s);
    bit moved;
    do begin
      moved = 1'b0;
      for (int k = 0; k < 3; k++)
        for (int i = 0; i < brx.pending(k); i++) begin
          longint due = brx.exp_cycle[k][(brx.head[k] + i) % $size(brx.exp_cycle, 2)];
          if (due > s + 3) break;
          if (due >= s - 1) moved = 1'b1;
        end
      if (moved) s += 8;
    end while (moved);
    return s;
  endfunction

  task automatic load_chain(longint s);
    load_move(load_quiet_cycle(s > cycle + 200 ? s : cycle + 200));
  endtask

  task automatic load_swap_slips(int frame, longint from, longint first, longint second);
    while (cycle < from) @(negedge clk);
    if (tb_frame != frame) fail($sformatf("frame %0d at cycle %0d, the slips were planned from frame %0d", tb_frame, cycle, frame));
    load_move(first);
    if (second >= 0) load_move(second);
  endtask

  // One report of each probe allocation, in the cycle before the cutoff and in the cutoff cycle.
  task automatic load_probe(longint at, int g);
    wait_cycles(at - 300 - cycle);
    pop.occ[LOAD_BEFORE] = LOAD_QUEUE;
    pop.occ[LOAD_AT] = LOAD_QUEUE;
    rpt.directed_add(pop.report_beat(LOAD_BEFORE, LOAD_ONU, g, LOAD_QUEUE), at - 1);
    rpt.directed_add(pop.report_beat(LOAD_AT, LOAD_ONU, g, LOAD_QUEUE), at);
    rpt.directed_wait();
    load_taken = rpt.dir_accepted[0] && rpt.dir_accepted[1];
  endtask

  // ONE SWAP
  task automatic load_case(int k);
    int cutoff = load_cutoff[k];
    int own = (cutoff > 1) ? cutoff : 1;  // a frame entered by a realign has no frame cycle 0
    int delay = load_delay[k];
    int mismatches = sb.errors;
    int errors = err_count;
    int sf;
    int g;
    int low_from = -1;
    int low_for = -1;
    longint start;
    longint first;
    longint second = -1;
    longint from;
    longint cut;
    longint edges[$];
    string kind;
    string where;

    // NEW TABLES
    load_pins(k);
    global_write(REG_CUTOFF, cutoff);
    commit_start();
    sf = commit_sf;

    // SHORT FRAMES UP TO THE ONE BEFORE THE SWAP
    if (k > 0) while (tb_frame < sf - 1) load_chain(frame_start(tb_frame) + LOAD_CHAIN);

    // SLIPS AND THE CUTOFF THE RULE GIVES
    start = frame_start(sf);
    case (load_kind[k])
      LOAD_EARLY: begin
        first = start - delay;
        start = first;
        from = first - 2000;
        g = sf;
        cut = first + ((cutoff > LOAD_HOLD) ? cutoff : LOAD_HOLD);
        kind = $sformatf("%0d early", delay);
      end
      LOAD_TWICE: begin
        first = start + delay;
        second = start + LOAD_SECOND;
        from = start;
        g = sf + 2;
        cut = (second + own > start + LOAD_HOLD) ? second + own : start + LOAD_HOLD;
        kind = $sformatf("%0d and %0d", delay, LOAD_SECOND);
      end
      default: begin
        first = start + delay;
        from = start;
        g = sf + 1;
        cut = (first + own > start + LOAD_HOLD) ? first + own : start + LOAD_HOLD;
        kind = $sformatf("%0d", delay);
      end
    endcase
    where = $sformatf("swap %0d, CUTOFF %0d, slip %s:", sf, cutoff, kind);

    load_done = 1'b0;
    fork
      begin
        fork
          load_swap_slips((load_kind[k] == LOAD_EARLY) ? sf - 1 : sf, from, first, second);
          load_probe(cut, g);
        join
        load_done = 1'b1;
      end
    join_none
    commit_finish();
    pins_swapped();
    while (!load_done) @(posedge clk);
    if (tb_frame != g) fail($sformatf("%s frame %0d after the slips, expected %0d", where, tb_frame, g));
    if (!load_taken) fail($sformatf("%s probe reports not accepted in cycles %0d and %0d", where, cut - 1, cut));

    // READY LOW FROM THE CUTOFF
    // s_ntc_tready must fall exactly in the cutoff cycle and rise 32 cycles later, with no
    // other change from the start of the swap frame. The min build holds it high.
    wait_cycles(cut + 100 - cycle);
    edges = load_ready_edge.find(c) with (c >= start - 8 && c <= cut + 100);
    if (edges.size() == 2) begin
      low_from = int'(edges[0] - start);
      low_for = int'(edges[1] - edges[0]);
    end
    if (NOTICE_EN != 0) begin
      if (edges.size() != 2 || edges[0] != cut || edges[1] != cut + 32)
        fail($sformatf("%s s_ntc_tready low from cycle %0d of the swap frame for %0d cycles in %0d changes, expected from %0d for 32",
                       where, low_from, low_for, edges.size(), cut - start));
    end else if (edges.size() != 0) fail($sformatf("%s s_ntc_tready changed %0d times in the min build", where, edges.size()));

    // MAPS OF THE CUTOFF AND OF THE NEXT ONE
    // The report in the cycle before the cutoff counts in map g + 2, and the one in the cutoff
    // cycle only in map g + 3. The frames from the swap frame to g - 1 took no cutoff.
    load_chain(cut + LOAD_CHAIN);
    wait_cycles(LOAD_SETTLE);
    for (int t = sf + 2; t < g + 2; t++)
      if (load_headers.exists(t)) fail($sformatf("%s map %0d sent, its frame %0d took no cutoff", where, t, t - 2));
    for (int t = g + 2; t <= g + 3; t++) begin
      int slot = t % sink.RING;
      if (!load_headers.exists(t) || load_headers[t] != 1 || sink.map_frame[slot] != t || sink.map_aborted[slot])
        fail($sformatf("%s map %0d not delivered once and whole", where, t));
    end
    if (watch_get(0, g + 2) != LOAD_QUEUE || watch_get(1, g + 2) != 0 || watch_get(1, g + 3) != LOAD_QUEUE)
      fail($sformatf("%s allocation %0d granted %0d words in map %0d, allocation %0d %0d in map %0d and %0d in map %0d, expected %0d, 0 and %0d",
                     where, LOAD_BEFORE, watch_get(0, g + 2), g + 2, LOAD_AT, watch_get(1, g + 2), g + 2,
                     watch_get(1, g + 3), g + 3, LOAD_QUEUE, LOAD_QUEUE));
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    if (err_count != errors) load_failed++;
    $display("%4d  %6d  %-12s  %4d  %5d  %10d  %10d  %7d  %8d  %8d  %8d", k, cutoff, kind, sf, g, cut - start, low_from,
             low_for, watch_get(0, g + 2), watch_get(1, g + 2), watch_get(1, g + 3));
  endtask

  // Realigns inside the swap hold while notices come at full load and reports flow. Each
  // commit moves CUTOFF among 0, 1 and 1,500 and puts a new slot at the head of the pinned
  // order. Between swaps, slips at frame cycle 10,000 bring the next superframe start nearer.
  // Every slip comes after the map of the last cutoff has been delivered, so no map is aborted.
  // A frame ended by a slip checks no map at DEADLINE, and the short runs of this population
  // deliver the map of every frame that reaches its DEADLINE cycle well before it, so
  // DEADLINE_MISS stays 0 as well.
  task automatic test_swap_realign_load();
    int ready;

    start_up();
    load_population(ready);
    wait_frame(ready);

    // A saturated allocation reports only after a burst, and without polling it needs a first
    // report to be granted at all.
    for (int o = 0; o < LOAD_ONU; o++) rpt.push(pop.report_beat(2 * o, o, tb_frame, pop.occ[2 * o]));
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    watch_clear(LOAD_BEFORE, LOAD_AT);
    load_watch = 1'b1;
    ntc_gen_last = 1 << 30;
    ntc.full_load = 1'b1;

    $display("Cycles are counted from word 0 of the swap frame, or from the early strobe. Grants are in words, and");
    $display("s_ntc_tready reads -1 in the min build.");
    $display("%4s  %6s  %-12s  %4s  %5s  %10s  %10s  %7s  %8s  %8s  %8s", "case", "CUTOFF", "slip", "swap",
             "frame", "cutoff at", "ready low", "for", "a10 g+2", "a11 g+2", "a11 g+3");
    for (int k = 0; k < LOAD_CASES; k++) load_case(k);

    if (NOTICE_EN) notice_counters_check();
    else ntc.full_load = 1'b0;
    wait_frame(tb_frame + 3);
    counter_expect(CNT_SLIP, load_slips, "SLIP");
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    flag_expect(FL_ABORT, 1'b0, "ABORT");
    monitor_counters_expect();
    brx.print_summary();
    if (load_failed != 0) fail($sformatf("%0d of %0d swaps failed", load_failed, LOAD_CASES));
    note($sformatf("%0d slips, %0d maps seen, %0d records and %0d strobes checked by the scoreboard", load_slips,
                   sink.maps_seen, sb.records_checked, sb.strobes_checked));
  endtask
