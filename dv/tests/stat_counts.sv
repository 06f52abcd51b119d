  // Granted and received words of four ONUs, one of them silent, through the statistics
  // window, with a clear of one allocation and two clear-all sweeps in mid-traffic. Without
  // the statistics every read returns 0.

  // STATISTICS MODEL
  // Every update of the watched allocations with the cycle of its event. A counter may lag
  // its events by up to 4,096 cycles, so a read or clear near an event has a range of
  // correct outcomes, and the model keeps the range of the first event still counted.
  localparam int ST_ALLOCS = 8;
  localparam int ST_LAG = 4096 + 64;  // update latency plus the register crossing
  longint st_cycle[2][ST_ALLOCS][$];
  longint st_words[2][ST_ALLOCS][$];
  int st_first_min[2][ST_ALLOCS];
  int st_first_max[2][ST_ALLOCS];
  int st_silent = -1;
  bit st_on = 1'b0;
  int st_seen_frame = -1;
  longint st_meas_cycle[$];
  int st_meas_word[$];
  int st_meas_frame[$];
  int st_meas_burst[$];
  longint st_missing_bursts = 0;

  function automatic int st_count_before(int c, int a, longint limit, bit inclusive);
    int n = 0;
    foreach (st_cycle[c][a][i]) if (st_cycle[c][a][i] < limit || (inclusive && st_cycle[c][a][i] == limit)) n = i + 1;
    return n;
  endfunction

  function automatic void st_event(int c, int a, longint at, longint words);
    st_cycle[c][a].push_back(at);
    st_words[c][a].push_back(words);
  endfunction

  // A clear requested between edges c0 and c1 drops the events before it.
  function automatic void st_cleared(int a, longint c0, longint c1);
    for (int c = 0; c < 2; c++) begin
      st_first_min[c][a] = st_count_before(c, a, c0 - ST_LAG, 1'b0);
      st_first_max[c][a] = st_count_before(c, a, c1, 1'b1);
    end
  endfunction

  // Whether a value read between edges c0 and c1 is a run of whole events that the rules allow.
  function automatic bit st_allowed(int c, int a, longint value, longint c0, longint c1,
                                    output longint low, output longint high);
    int last_min = st_count_before(c, a, c0 - ST_LAG, 1'b0);
    int last_max = st_count_before(c, a, c1, 1'b1);
    bit ok = 1'b0;
    low = -1;
    high = -1;
    for (int i = st_first_min[c][a]; i <= st_first_max[c][a]; i++) begin
      longint sum = 0;
      for (int j = i; j <= last_max; j++) begin
        if (j > i) sum += st_words[c][a][j-1];
        if (j < last_min) continue;
        if (low < 0 || sum < low) low = sum;
        if (sum > high) high = sum;
        if (sum == value) ok = 1'b1;
      end
    end
    return ok;
  endfunction

  // Delivered maps: grant records are granted words, and every burst of a speaking ONU gets
  // its delimiter measured on the planned word a few cycles after that word passes.
  task automatic st_watch_maps();
    forever begin
      @(posedge clk);
      while (st_on && sink.last_frame > st_seen_frame) begin
        int f = (st_seen_frame < 0) ? sink.last_frame : st_seen_frame + 1;
        int slot = f % sink.RING;
        st_seen_frame = f;
        if (sink.map_frame[slot] != f || sink.map_aborted[slot] || !tb_running) continue;
        for (int g = 0; g < sink.map_ngrant[slot]; g++)
          if (sink.grant_alloc[slot][g] < ST_ALLOCS)
            st_event(0, sink.grant_alloc[slot][g], sink.map_done_cycle[slot], sink.grant_len[slot][g]);
        for (int b = 0; b < sink.map_nburst[slot]; b++) begin
          profile_t pr = ep_prof[epoch_of_map(f)][sink.burst_prof[slot][b]];
          int d = sink.burst_start[slot][b] + pr.guard + pr.preamble;
          if (sink.burst_onu[slot][b] == st_silent) begin
            st_missing_bursts++;
            continue;
          end
          st_meas_cycle.push_back(word_cycle(word_index(f, d)) + 6);
          st_meas_word.push_back(d);
          st_meas_frame.push_back(f);
          st_meas_burst.push_back(b);
        end
      end
    end
  endtask

  task automatic st_drive_meas();
    forever begin
      @(posedge clk);
      tp_meas_valid <= 1'b0;
      if (st_meas_cycle.size() > 0 && st_meas_cycle[0] <= cycle) begin
        int slot = st_meas_frame[0] % sink.RING;
        int b = st_meas_burst[0];
        tp_meas_valid <= 1'b1;
        tp_meas_word <= 17'(st_meas_word[0]);
        tp_meas_bit <= 5'd0;
        for (int i = 0; i < sink.burst_count[slot][b]; i++) begin
          int g = sink.burst_first[slot][b] + i;
          if (sink.grant_alloc[slot][g] < ST_ALLOCS)
            st_event(1, sink.grant_alloc[slot][g], cycle + 1, sink.grant_len[slot][g]);
        end
        void'(st_meas_cycle.pop_front());
        void'(st_meas_word.pop_front());
        void'(st_meas_frame.pop_front());
        void'(st_meas_burst.pop_front());
      end
    end
  endtask

  task automatic stat_read(int c, int a, output longint value, output longint c0, output longint c1);
    bit [31:0] low;
    bit [31:0] high;
    reg_write(12'h320, (c << 16) | a);
    c0 = cycle;
    reg_read(12'h324, low);
    c1 = cycle;
    reg_read(12'h328, high);
    if (high[31:16] != 0) fail($sformatf("STAT_HI reads 0x%08h, bits 31:16 set", high));
    value = {high[15:0], low};
  endtask

  task automatic stat_check(string when);
    string counter_name[2] = '{"granted", "received"};
    for (int a = 0; a < ST_ALLOCS; a++)
      for (int c = 0; c < 2; c++) begin
        longint value;
        longint c0;
        longint c1;
        longint low;
        longint high;
        stat_read(c, a, value, c0, c1);
        if (STAT_EN == 0) begin
          if (value != 0) fail($sformatf("%s: allocation %0d %s words read %0d without statistics", when, a,
                                         counter_name[c], value));
        end else if (!st_allowed(c, a, value, c0, c1, low, high))
          fail($sformatf("%s: allocation %0d %s words read %0d, expected %0d to %0d in whole records", when, a,
                         counter_name[c], value, low, high));
        if (c == 1 && a / 2 == st_silent && value != 0)
          fail($sformatf("%s: allocation %0d of the silent ONU has %0d received words", when, a, value));
      end
  endtask

  task automatic stat_clear_one(int a);
    longint c0 = cycle;
    reg_write(12'h32C, a);
    st_cleared(a, c0, cycle);
  endtask

  // CLEAR-ALL SWEEP
  // Starts a clear-all and aims a STAT_LO read or a clear of allocation a at its sweep of
  // 1,024 cycles. The sweep starts after the clear-all request, so it cannot end before
  // c0 + 1,024, and a STATUS read that does not wait bounds the crossing of the access. An
  // access that waits must be answered after the sweep, and a read must return 0. The framer
  // takes a map it was holding as soon as the sweep has started.
  task automatic stat_sweep_meet(bit is_read, int a, int held);
    string what = is_read ? "STAT_LO read" : "clear of one allocation";
    longint c0;
    longint c1;
    longint r0;
    longint r1;
    longint trip;
    bit [31:0] word;
    int slot = held % sink.RING;

    if (is_read) reg_write(12'h320, a);
    c0 = cycle;
    reg_write(12'h32C, 32'h8000_0000);
    c1 = cycle;
    sink.hold_until = 0;
    for (int i = 0; i < ST_ALLOCS; i++) st_cleared(i, c0, c1);
    reg_read(12'h330, word);
    trip = cycle - c1;
    if (word[0] != (STAT_EN != 0))
      fail($sformatf("STAT_STATUS.SWEEP reads %0d right after the clear-all write", word[0]));

    r0 = cycle;
    if (is_read) reg_read(12'h324, word);
    else reg_write(12'h32C, a);
    r1 = cycle;
    if (!is_read) st_cleared(a, r0, r1);
    note($sformatf("clear-all requested at cycle %0d, answered at %0d, %s issued at %0d and answered at %0d", c0,
                   c1, what, r0, r1));
    if (is_read && word != 0) fail($sformatf("STAT_LO read during the clear-all sweep returns %0d, expected 0", word));
    if (STAT_EN != 0) begin
      if (r0 + trip >= c0 + 1024)
        fail($sformatf("%s issued at cycle %0d with a round trip of %0d cycles, too late for the sweep from %0d",
                       what, r0, trip, c0));
      if (r1 < c0 + 1024)
        fail($sformatf("%s answered %0d cycles after the clear-all request, before the sweep can have ended", what,
                       r1 - c0));
      if (r1 - r0 > 1100) fail($sformatf("%s during the sweep took %0d cycles", what, r1 - r0));
    end
    reg_read(12'h330, word);
    if (word[0]) fail($sformatf("STAT_STATUS.SWEEP set after the %s", what));

    while (sink.last_frame < held) @(posedge clk);
    if (sink.map_frame[slot] != held || sink.map_done_cycle[slot] >= c0 + 1024)
      fail($sformatf("held map %0d not taken within 1,024 cycles of the clear-all request", held));
  endtask

  task automatic test_stat_counts();
    localparam int ONUS = 4;
    int ready;
    bit [31:0] word;
    longint total[2];

    phy_take();
    start_up();
    reg_write(12'h0BC, 0);
    st_silent = ONUS - 1;
    for (int c = 0; c < 2; c++)
      for (int a = 0; a < ST_ALLOCS; a++) begin
        st_first_min[c][a] = 0;
        st_first_max[c][a] = 0;
      end
    st_on = 1'b1;
    fork
      st_watch_maps();
      st_drive_meas();
    join_none
    population(ONUS, 2, 3000, 16, 1'b1, ready);
    wait_frame(ready + 2);
    stat_check("in service");

    // one allocation cleared while its bursts come in
    wait_frame_cycle(tb_frame + 1, 30000 + pop.rnd() % 20000);
    stat_clear_one(2);
    wait_frame(tb_frame + 2);
    stat_check("after a clear of allocation 2");

    // clear-all sweeps started while the framer holds a map, one met by a read, one by a clear
    for (int i = 0; i < 2; i++) begin
      wait_frame_cycle(tb_frame + 1, 45000);
      sink.hold_until = cycle + 1_000_000;
      while (!m_map_tvalid && tb_fcycle < 58000) @(posedge clk);
      if (!m_map_tvalid) fail("no map waiting at the framer by frame cycle 58,000");
      stat_sweep_meet(i == 0, i == 0 ? 2 : 0, sink.last_frame + 1);
    end
    wait_frame(tb_frame + 2);
    stat_check("after the clear-all sweep");
    wait_frame(tb_frame + 2);
    stat_check("two frames on");

    // the counters saw traffic, and the silent ONU was missed
    for (int c = 0; c < 2; c++) begin
      total[c] = 0;
      for (int a = 0; a < ST_ALLOCS; a++) foreach (st_words[c][a][i]) total[c] += st_words[c][a][i];
    end
    note($sformatf("granted words %0d, received words %0d, bursts of the silent ONU %0d", total[0], total[1],
                   st_missing_bursts));
    if (total[0] == 0 || total[1] == 0) fail("no granted or no received words in the run");
    reg_read(12'h0F0, word);
    if (word == 0 || word > st_missing_bursts)
      fail($sformatf("MON_MISSING reads %0d with %0d bursts of the silent ONU", word, st_missing_bursts));
    reg_expect(12'h0EC, 0, 32'hFFFF_FFFF, "MON_UNMATCHED with every delimiter on its word");
    flags_read(word);
    if (!word[18]) fail("MISS_BURST flag clear with a silent ONU");
  endtask
