  // Discovery of a population, ranging at delays spread from 0 to EQD_MAX, then slow drift
  // of every fourth ONU while the arrival monitor corrects their EqD. Drifter i moves by
  // rate_first + i x rate_step millibits a frame, alternately late and early, and has a fixed
  // grant of drift_fixed words when that is above 0.
  task automatic range_drift_run(int onus, int drifters, int drift_frames, int rate_first = 1500,
                                 int rate_step = 500, int drift_fixed = 0);
    localparam int SPREAD = 1000;
    int eqd_max;
    int drifter[] = new[drifters];
    bit drifts[] = new[onus];
    longint rate[] = new[drifters];
    int ranged_frame;
    int limit;
    int most_corrections;
    bit [31:0] value;

    for (int i = 0; i < drifters; i++) begin
      drifter[i] = 3 + 4 * i;
      drifts[drifter[i]] = 1'b1;
    end

    start_up();
    eqd_max = 32 * sh_teq;
    window_config(eqd_max, 40, 12000, SPREAD, 3);
    for (int o = 0; o < onus; o++) begin
      onu_delay(o, int'((longint'(o) * eqd_max) / (onus - 1)));
      pop.disc_answer[o] = 1'b1;
    end
    pop.meas_on = 1'b1;
    pop.energy_on = 1'b1;
    commit_ok();

    // discovery
    reg_write(REG_RANGE_CMD, 32'h1);
    limit = tb_frame + 8;
    while ((sb.model.n_windows == 0 || sb.model.win_out) && tb_frame < limit) @(posedge clk);
    wait_cycles(200);
    if (sb.model.n_windows != 1) fail($sformatf("%0d windows after DISC_NOW, expected 1", sb.model.n_windows));
    note($sformatf("discovery: %0d answers, %0d logged by the model", pop.disc_answers_sent,
                   sb.model.disc_log_word.size()));
    if (sb.model.disc_log_word.size() != onus)
      fail($sformatf("%0d delimiters in the discovery window, expected %0d", sb.model.disc_log_word.size(), onus));
    reg_expect(REG_DISC_LOG_LEVEL, sb.model.disc_log_word.size(), 32'h3F, "DISC_LOG_LEVEL");
    while (sb.model.disc_log_word.size() != 0) begin
      bit [31:0] want = {1'b1, 9'd0, 5'(sb.model.disc_log_bit[0]), 17'(sb.model.disc_log_word[0])};
      reg_read(REG_DISC_LOG, value);
      if (value != want) fail($sformatf("DISC_LOG reads 0x%08h, expected 0x%08h", value, want));
      void'(sb.model.disc_log_word.pop_front());
      void'(sb.model.disc_log_bit.pop_front());
    end
    reg_expect(REG_DISC_LOG, 32'h0, 32'hFFFF_FFFF, "DISC_LOG when empty");
    reg_expect(REG_DISC_LOG_LEVEL, 0, 32'h3F, "DISC_LOG_LEVEL when empty");
    for (int o = 0; o < onus; o++) pop.disc_answer[o] = 1'b0;

    // ranging of all, one window at a time
    // An ONU granted from its reports alone is not planned in every frame, because each
    // report nets out the grants already planned, so a block of 16 samples can take more
    // than 40 frames. A fixed grant gives a drifter one burst, and one sample, a frame.
    onus_ranging(0, onus, 1, 0);
    for (int o = 0; o < onus; o++) begin
      sla_set(o, drifts[o] ? 64 * drift_fixed : 0, 64 * 300, 20000, 8, o);
      pop.load[o] = 64 * 250;
    end
    commit_ok();
    for (int o = 0; o < onus; o++) wait_onu_state(o, OST_SERVICE, 3 * onus + 24, "in service");
    ranged_frame = tb_frame;
    note($sformatf("all %0d ONUs ranged and in service by frame %0d, %0d windows", onus, ranged_frame,
                   sb.model.n_windows));
    for (int o = 0; o < onus; o += 5) onu_ctx_expect(o);
    flag_expect(FL_RANGED, 1'b1, "RANGED");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");

    // slow drift, both ways, the last ONU (at EQD_MAX) included; an early arrival must
    // stay within OPEN_LEAD (256 bits) to be matched at all, so the rates stay at a few bits
    // a frame against blocks of 16 samples
    for (int i = 0; i < drifters; i++) begin
      rate[i] = ((i % 2 == 0 || i == drifters - 1) ? 1 : -1) * (rate_first + rate_step * i);
      pop.eqd_check[drifter[i]] = 1'b0;
      pop.set_drift(drifter[i], rate[i]);
    end
    brx.clear_results();
    wait_frame(ranged_frame + drift_frames);

    // Each correction closes a block of 16 samples, and a drifter sends at most one burst a frame.
    most_corrections = drift_frames / 16 + 1;

    $display("ONU  required EqD  drift bits/frame  drifted bits  corrections  worst error bits  last error bits");
    for (int i = 0; i < drifters; i++) begin
      int o = drifter[i];
      longint drifted = pop.drift_at(o, cycle_word(cycle, 1'b0));
      $display("%3d  %12d  %16.1f  %12d  %11d  %16d  %15d", o, pop.eqd_req[o], real'(rate[i]) / 1000.0,
               drifted, sb.model.corrections[o], sb.model.max_abs_err[o], sb.model.last_err[o]);
      if (sb.model.corrections[o] < 1 || sb.model.corrections[o] > most_corrections)
        fail($sformatf("%0d drift corrections for ONU %0d, expected 1 to %0d", sb.model.corrections[o], o,
                       most_corrections));
      if (sb.model.max_abs_err[o] > 512)
        fail($sformatf("ONU %0d left its drift window by %0d bits", o, sb.model.max_abs_err[o]));
    end
    for (int o = 0; o < onus; o++)
      if (!drifts[o] && sb.model.corrections[o] != 0)
        fail($sformatf("%0d drift corrections for ONU %0d, which does not drift", sb.model.corrections[o], o));
    if (sb.model.n_suspend != 0) fail($sformatf("%0d suspensions while drifting", sb.model.n_suspend));
    note($sformatf("rogue words %0d", sb.model.n_rogue));
    if (sb.model.n_rogue != 0) fail("rogue words counted with no rogue transmitter");
    brx.print_summary();
    for (int k = 0; k < 3; k++)
      if (brx.strobes_exact[k] != brx.strobes_seen[k] || brx.strobes_seen[k] == 0)
        fail($sformatf("%s strobes: %0d seen, %0d exact", brx.kind_name[k], brx.strobes_seen[k],
                       brx.strobes_exact[k]));
    for (int i = 0; i < drifters; i++) onu_ctx_expect(drifter[i]);
    monitor_counters_expect();
    flag_expect(FL_SUSPEND, 1'b0, "SUSPEND");
  endtask

  task automatic test_range_drift();
    range_drift_run(32, 8, 64);
  endtask
