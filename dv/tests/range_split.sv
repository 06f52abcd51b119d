  // ONU 0 at EqD 0 and ONU 1 at eqd_max asked to range, with a light load on
  // every ONU of the test.
  task automatic two_onu_ranging(int eqd_max, int onus);
    onu_delay(0, 0);
    onu_delay(1, eqd_max);
    pop.meas_on = 1'b1;
    pop.energy_on = 1'b1;
    onus_ranging(0, onus, 1, 0);
    for (int o = 0; o < onus; o++) begin
      sla_set(o, 0, 64 * 200, 20000, 8, o);
      pop.load[o] = 64 * 150;
    end
  endtask

  // Ranging windows of two parts whose second part is one word long, on profile 0 with
  // CLOSE_LAG(0) at the least the monitor rule takes (DELIM(0) + 8), so the lock close falls
  // on the word after the window. The same table with CLOSE_LAG(0) two words shorter would
  // close the lock before the frame end and is refused first.
  task automatic test_range_split();
    localparam int EQD_MAX = 32000;
    localparam int RESP = 24;
    localparam int ONUS = 2;
    profile_t pr;
    profile_t early_close;
    int len;
    int qw;
    int windows = 0;

    start_up();
    pr = sh_prof[0];
    early_close = pr;
    early_close.close_lag = pr.delim + 6;
    len = EQD_MAX / 32 + RESP + prof_overhead(pr) + 8;
    qw = len - 1;
    note($sformatf("window of %0d words, first part %0d words, grant at word %0d", len, qw,
                   100000 - qw + EQD_MAX / 32));
    window_config(EQD_MAX, RESP, qw, 0, 2);
    two_onu_ranging(EQD_MAX, ONUS);

    // REFUSAL
    profile_write(0, early_close);
    begin
      int refused = sb.model.count.refused;
      commit_start();
      commit_finish(1'b0, RSN_MONITOR);
      if (sb.model.count.refused == refused)
        fail($sformatf("model takes CLOSE_LAG(0) %0d with DELIM(0) %0d", early_close.close_lag,
                       early_close.delim));
      else if (sb.model.refuse_reason != RSN_MONITOR)
        fail($sformatf("model refuses with reason %0d, expected %0d", sb.model.refuse_reason,
                       RSN_MONITOR));
    end

    // RANGING WITH THE SHORTEST SECOND PART
    profile_write(0, pr);
    commit_ok();
    for (int o = 0; o < ONUS; o++) wait_onu_state(o, OST_SERVICE, 24, "in service");
    wait_frame(tb_frame + 3);

    for (int f = tb_frame - 24; f <= tb_frame; f++) begin
      int slot = f % sink.RING;
      if (f < 0 || sink.map_frame[slot] != f) continue;
      for (int w = 0; w < sink.map_nwin[slot]; w++)
        if (sink.win_kind[slot][w] == RT_RANGING && sink.win_start[slot][w] == 100000 - qw + EQD_MAX / 32)
          windows++;
    end
    note($sformatf("%0d ranging windows of two parts seen in the maps, %0d in the model", windows,
                   sb.model.n_windows));
    if (windows != ONUS || sb.model.n_windows != ONUS)
      fail($sformatf("%0d windows in the maps and %0d in the model, expected %0d", windows,
                     sb.model.n_windows, ONUS));
    for (int o = 0; o < ONUS; o++) begin
      if (sb.model.onu_eqd[o] != pop.eqd_req[o])
        fail($sformatf("ONU %0d EqD %0d, required %0d", o, sb.model.onu_eqd[o], pop.eqd_req[o]));
      onu_ctx_expect(o);
    end
    if (sb.model.n_unmatched != 0) fail($sformatf("%0d unmatched delimiters", sb.model.n_unmatched));
    if (sb.model.n_rogue != 0) fail($sformatf("%0d rogue words with no rogue transmitter", sb.model.n_rogue));
    flag_expect(FL_UNMATCHED, 1'b0, "UNMATCHED");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");
    monitor_counters_expect();
    brx.print_summary();
  endtask
