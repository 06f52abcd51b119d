  // rst alone while a ranging window is outstanding: before its grant went out, between the
  // ONU's delimiter and the lock close, and between the lock close and the result. ONU 1 runs
  // with a preset EqD throughout. After each reset the interrupted ONU is ranged in full
  // before the window of the next one is cut short. The ranged ONUs hold a stale EqD from
  // the start, which must not show in their ranging.
  localparam int RANGE_RST_CASES = 3;
  localparam int RANGE_RST_EQD_MAX = 320000;

  // Preset ONU 1 and ONUs first..first+count-1 enabled for ranging, committed.
  task automatic range_rst_config(int first, int count);
    window_config(RANGE_RST_EQD_MAX, 12, 12000, 0, 3);
    reg_write(REG_IRQ_EN, 32'h1 << FL_RANGED);
    onus_preset(1, 1, 1, 0);
    onus_ranging(first, count, 1, 0);
    sla_set(1, 64 * 50, 64 * 300, 20000, 8, 1);
    pop.load[1] = 64 * 200;
    for (int o = first; o < first + count; o++) begin
      sla_set(o, 64 * 50, 64 * 300, 20000, 8, o);
      pop.load[o] = 64 * 200;
    end
    commit_ok();
  endtask

  // The ONU must be ranged to its own required EqD, as a first ranging gives it.
  task automatic range_rst_ranged(int o);
    wait_onu_state(o, OST_SERVICE, 12, "in service");
    note($sformatf("ONU %0d ranged with EqD %0d bits, required %0d", o, sb.model.onu_eqd[o], pop.eqd_req[o]));
    if (sb.model.onu_eqd[o] != pop.eqd_req[o])
      fail($sformatf("ONU %0d ranged with EqD %0d bits, required %0d", o, sb.model.onu_eqd[o], pop.eqd_req[o]));
    onu_ctx_expect(o);
  endtask

  // Waits until the ranging window of ONU o reaches the given point.
  task automatic range_rst_reach(int point, int o);
    longint limit = cycle + 10 * 66667;
    int t;
    int e;
    profile_t pr;
    int burst;
    int ew;
    int len;
    int w;
    longint close_cycle;
    longint result_cycle;
    longint meas_cycle;
    bit pending;

    while (!(sb.model.win_out && !sb.model.win_disc && sb.model.win_onu == o) && cycle < limit) @(posedge clk);
    if (!sb.model.win_out) abort_test($sformatf("no ranging window for ONU %0d", o));

    // one-part geometry at the end of frame t
    t = sb.model.win_t;
    e = epoch_of_map(t);
    pr = ep_prof[e][0];
    burst = prof_overhead(pr) + 8;
    ew = (ep_eqdmax[e] + 31) / 32;
    len = ew + ep_resp[e] + burst;
    w = FRAME_WORDS - len;
    if (len > ep_qw[e]) abort_test($sformatf("window of %0d words does not fit in one part", len));
    if (sb.model.win_w != w || sb.model.win_len != len)
      fail($sformatf("model places the window at %0d for %0d words, expected %0d for %0d", sb.model.win_w,
                     sb.model.win_len, w, len));
    close_cycle = word_cycle(word_index(t, w + len - burst + pr.guard + pr.preamble + pr.close_lag));
    result_cycle = word_cycle(word_index(t, w + len - 1)) + 512;

    case (point)
      0: begin
        wait_cycles(16);
        pending = 1'b0;
        foreach (sb.model.maps[i]) if (sb.model.maps[i].frame == t) pending = 1'b1;
        if (!pending) fail($sformatf("map %0d with the grant of ONU %0d already out", t, o));
      end
      1: begin
        while (pop.last_answer_onu != o && cycle < limit) @(posedge clk);
        if (pop.last_answer_onu != o) abort_test($sformatf("ONU %0d never answered its grant", o));
        if (pop.last_answer_delim < 32 * word_index(t, w) || pop.last_answer_delim >= 32 * word_index(t, w + len))
          fail($sformatf("answer of ONU %0d outside its window", o));
        meas_cycle = word_cycle(pop.last_answer_delim / 32) + 256 + 4;
        while (cycle < meas_cycle) @(posedge clk);
        if (sb.model.win_inside != 1) fail($sformatf("model saw %0d delimiters in the window", sb.model.win_inside));
        if (cycle + 200 > close_cycle) fail($sformatf("delimiter of ONU %0d measured too close to the lock close", o));
      end
      default: begin
        while (cycle < close_cycle + 300) @(posedge clk);
        if (cycle + 100 > result_cycle || !sb.model.win_out)
          fail($sformatf("window of ONU %0d decided before the reset point", o));
        if (sb.model.win_inside != 1) fail($sformatf("model saw %0d delimiters in the window", sb.model.win_inside));
      end
    endcase
    note($sformatf("rst in the window of ONU %0d for frame %0d, lock close at cycle %0d, result at cycle %0d", o, t,
                   close_cycle, result_cycle));
  endtask

  // rst alone for 64 cycles, the AXI reset held inactive. The ONUs keep their EqD.
  task automatic range_rst_pulse();
    rst <= 1'b1;
    @(posedge clk);
    sink.clear();
    brx.clear();
    pop.keep_eqd = 1'b1;
    pop.clear();
    rpt.clear();
    ntc.clear();
    pins_clear();
    tb_running = 1'b0;
    tb_frame = 0;
    repeat (64) @(posedge clk);
    rst <= 1'b0;
    mirror_reset();
  endtask

  // Reset values after rst, then empty maps and no strobe once the time base runs again.
  task automatic range_rst_after(int o);
    bit [127:0] entry;
    int maps_before;
    int empty_before;
    longint answers_before;
    int onus[2];

    wait_ready();
    reg_expect(REG_STATUS, 32'h2, 32'hF, "STATUS after rst");
    reg_expect(REG_FLAGS, 32'h0, 32'hFFFF_FFFF, "FLAGS after rst");
    reg_expect(REG_IRQ_EN, 32'h0, 32'hFFFF_FFFF, "IRQ_EN after rst");
    if (irq !== 1'b0) fail("irq high after rst");
    // the free-running time base reaches its first cutoff long after these reads
    for (int i = 0; i < 16; i++) counter_expect(i, 0, $sformatf("%s after rst", counter_names[i]));
    for (int i = 0; i < 15; i++)
      reg_expect(REG_NTC_BASE + 12'(4 * i), 0, 32'hFFFF_FFFF, $sformatf("%s after rst", counter2_names[i]));
    reg_expect(REG_CNT_ROGUE_FRAME, 0, 32'hFFFF_FFFF, "ROGUE_FRAME after rst");
    reg_expect(REG_RANGE_ONU, 0, 32'hFFFF_FFFF, "RANGE_ONU after rst");
    reg_expect(REG_MON_ONU, 0, 32'hFFFF_FFFF, "MON_ONU after rst");
    reg_expect(REG_DISC_LOG_LEVEL, 0, 32'hFFFF_FFFF, "DISC_LOG_LEVEL after rst");
    reg_expect(REG_EQD_MAX, 1600000, 32'hFFFF_FFFF, "EQD_MAX after rst");
    reg_expect(REG_QW_ALLOW, 0, 32'hFFFF_FFFF, "QW_ALLOW after rst");
    reg_expect(REG_RESP_TIME, 0, 32'hFFFF_FFFF, "RESP_TIME after rst");
    reg_expect(REG_RANGE_RETRY, 3, 32'hFFFF_FFFF, "RANGE_RETRY after rst");
    onus = '{1, o};
    foreach (onus[i]) begin
      int onu = onus[i];
      table_read(TBL_OCTX, onu, entry);
      if (entry != 0) fail($sformatf("ONU %0d context after rst 0x%016h", onu, entry[63:0]));
      table_read(TBL_ONU, onu, entry);
      if (entry != 0) fail($sformatf("ONU %0d shadow entry after rst 0x%016h", onu, entry[63:0]));
      table_read(TBL_ONU_ACT, onu, entry);
      if (entry != 0) fail($sformatf("ONU %0d active entry after rst 0x%016h", onu, entry[63:0]));
    end

    timebase_start();
    brx.clear_results();
    maps_before = sink.maps_seen;
    empty_before = sink.maps_empty;
    answers_before = pop.answers_sent;
    wait_frame(4);
    if (sink.maps_seen == maps_before) fail("no map after rst");
    if (sink.maps_empty - empty_before != sink.maps_seen - maps_before)
      fail($sformatf("%0d maps with records before any configuration after rst",
                     (sink.maps_seen - maps_before) - (sink.maps_empty - empty_before)));
    for (int k = 0; k < 3; k++)
      if (brx.strobes_seen[k] != 0) fail($sformatf("%0d %s strobes after rst", brx.strobes_seen[k], brx.kind_name[k]));
    if (pop.answers_sent != answers_before) fail("ranging grant answered after rst");
    if (sb.model.n_windows != 0) fail($sformatf("model decided %0d windows after rst", sb.model.n_windows));
    reg_expect(REG_FLAGS, 32'h1 << FL_LOCK, 32'hFFFF_FFFF, "FLAGS after rst and lock");
  endtask

  task automatic test_range_rst();
    string point_name[RANGE_RST_CASES] = '{"before its grant went out", "between its delimiter and the lock close",
                                           "between the lock close and the result"};

    start_up();
    pop.meas_on = 1'b1;
    onu_delay(1, 150000);
    onu_delay(2, 123457);
    onu_delay(3, 250000);
    onu_delay(4, 31);
    pop.hold_eqd(2, 3000);
    pop.hold_eqd(3, 100000);
    pop.hold_eqd(4, 290000);
    range_rst_config(2, 1);

    // round k cuts the window of ONU 2 + k short, then ranges it in full after the reset
    for (int k = 0; k < RANGE_RST_CASES; k++) begin
      if (k > 0) begin
        range_rst_ranged(1 + k);
        wait_cycles(40);
        if (irq !== 1'b1) fail("irq low with RANGED set and enabled");
      end
      range_rst_reach(k, 2 + k);
      note($sformatf("rst alone %s of ONU %0d", point_name[k], 2 + k));
      range_rst_pulse();
      range_rst_after(2 + k);
      range_rst_config(2 + k, (k == RANGE_RST_CASES - 1) ? 1 : 2);
    end
    range_rst_ranged(1 + RANGE_RST_CASES);
    wait_frame(tb_frame + 3);

    flag_expect(FL_RANGED, 1'b1, "RANGED");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");
    if (sb.model.n_windows != 1 || sb.model.n_cancelled != 0)
      fail($sformatf("%0d windows and %0d cancelled after the last rst, expected 1 and 0", sb.model.n_windows,
                     sb.model.n_cancelled));
    onu_ctx_expect(1);
    monitor_counters_expect();
    brx.print_summary();
    for (int k = 0; k < 3; k++)
      if (brx.strobes_exact[k] != brx.strobes_seen[k] || brx.strobes_seen[k] == 0)
        fail($sformatf("%s strobes: %0d seen, %0d exact", brx.kind_name[k], brx.strobes_seen[k], brx.strobes_exact[k]));
  endtask
