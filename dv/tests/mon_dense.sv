  // The densest burst pattern the commit check admits: 64 ONUs of one word each on the
  // shortest profile that the monitor rule accepts, monitored over several frames. Two
  // tables just past the rule are refused first, one too dense for the expected-burst
  // list and one whose ranging window closes before its answer ends.
  task automatic test_mon_dense();
    localparam int ONUS = 64;
    localparam int FRAMES = 4;
    profile_t dense;
    profile_t crowded;
    profile_t early_close;
    int sf;
    int ready;
    int first;
    int used_peak = 0;
    int dense_frames = 0;
    longint meas_before;

    start_up();
    pop.place_onus(sh_teq);
    pop.meas_on = 1'b1;
    pop.energy_on = 1'b1;
    onus_preset(0, ONUS, 1, 0);
    for (int o = 0; o < ONUS; o++) sla_set(o, 64, 0, 100, 0, o);

    // M = 10 is the least the rule takes with these leads, M = 6 is not
    dense = prof_make(2, 6, 2, 8, 2, 10);
    crowded = prof_make(2, 2, 2, 8, 2, 10);
    early_close = prof_make(2, 6, 2, 8, 2, 9);

    // REFUSALS
    for (int p = 0; p < 4; p++) profile_write(p, crowded);
    mon_refusal("the crowded table");
    for (int p = 0; p < 4; p++) profile_write(p, dense);
    profile_write(0, early_close);
    mon_refusal("the early window close");

    // DENSEST LEGAL TABLE
    profile_write(0, dense);
    commit(1'b1, 0, -1, sf);
    ready = service_frame(sf, ONUS);
    wait_frame(ready);
    if (sb.model.n_unmatched != 0 || sb.model.n_missing != 0)
      fail("unmatched or missing bursts before the dense frames");
    brx.clear_results();
    meas_before = brx.meas_sent;
    first = tb_frame;

    fork
      begin
        while (tb_frame < first + FRAMES) begin
          @(posedge clk);
`ifndef PK_GATE
          if (dut.u_mon.u_list.used_reg > used_peak) used_peak = dut.u_mon.u_list.used_reg;
`endif
        end
      end
    join

    // the pattern must have been the dense one
    for (int f = first; f < first + FRAMES; f++) begin
      int slot = f % sink.RING;
      int spread;
      if (sink.map_frame[slot] != f) continue;
      spread = sink.burst_start[slot][sink.map_nburst[slot]-1] - sink.burst_start[slot][0];
      if (sink.map_nburst[slot] == ONUS && spread == (ONUS - 1) * (prof_overhead(dense) + 1))
        dense_frames++;
    end
    note($sformatf("%0d of %0d frames with %0d back-to-back bursts of %0d words, %0d delimiters, list peak %0d",
                   dense_frames, FRAMES, ONUS, prof_overhead(dense) + 1, brx.meas_sent - meas_before,
                   used_peak));
    if (dense_frames < FRAMES - 1) fail("the dense pattern was not planned");

    if (sb.model.n_unmatched != 0) fail($sformatf("%0d unmatched delimiters", sb.model.n_unmatched));
    if (sb.model.n_missing != 0) fail($sformatf("%0d missing bursts", sb.model.n_missing));
    if (sb.model.n_rogue != 0) fail($sformatf("%0d rogue words with no rogue transmitter", sb.model.n_rogue));
    if (sb.model.n_suspend != 0) fail($sformatf("%0d suspensions", sb.model.n_suspend));
    for (int k = 0; k < 3; k++)
      if (brx.strobes_exact[k] != brx.strobes_seen[k] || brx.strobes_seen[k] == 0)
        fail($sformatf("%s strobes: %0d seen, %0d exact", brx.kind_name[k], brx.strobes_seen[k],
                       brx.strobes_exact[k]));
    monitor_counters_expect();
    flag_expect(FL_UNMATCHED, 1'b0, "UNMATCHED");
    flag_expect(FL_MISS_BURST, 1'b0, "MISS_BURST");
    flag_expect(FL_ROGUE, 1'b0, "ROGUE");
    brx.print_summary();
  endtask

  // Commits the shadow bank, which the monitor rule must refuse in the block and
  // in the model. The model takes its verdict when the block does, so it is read
  // after the commit has ended.
  task automatic mon_refusal(string what);
    int refused = sb.model.count.refused;
    commit_start();
    commit_finish(1'b0, RSN_MONITOR);
    if (sb.model.count.refused == refused)
      fail($sformatf("model takes %s, expected refused with reason %0d", what, RSN_MONITOR));
    else if (sb.model.refuse_reason != RSN_MONITOR)
      fail($sformatf("model refuses %s with reason %0d, expected %0d", what,
                     sb.model.refuse_reason, RSN_MONITOR));
  endtask
