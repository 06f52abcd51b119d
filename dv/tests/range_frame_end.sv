  // Window grants at word 0, window grants elsewhere, counted over the maps of the frames
  // before the present one.
  int frame_end_scanned;
  int frame_end_grants[2];
  int frame_end_other;

  task automatic frame_end_scan();
    for (int f = frame_end_scanned; f < tb_frame; f++) begin
      int slot = f % sink.RING;
      if (sink.map_frame[slot] != f) continue;
      for (int w = 0; w < sink.map_nwin[slot]; w++)
        if (sink.win_start[slot][w] != 0) frame_end_other++;
        else frame_end_grants[sink.win_kind[slot][w] == RT_DISCOVERY]++;
    end
    frame_end_scanned = tb_frame;
  endtask

  task automatic frame_end_wait(int frames);
    repeat (frames) begin
      wait_frame(tb_frame + 1);
      frame_end_scan();
    end
  endtask

  // Ranging and discovery windows of two parts whose grant would cross the frame end. Each
  // window moves to 100,000 - EW and puts its grant at word 0 of the next frame. QW_ALLOW is
  // first one word short of the moved second part, which the commit refuses, then exactly
  // that part. EW lies between RESP_TIME and RESP_TIME + B, so both windows cross.
  task automatic test_range_frame_end();
    localparam int EQD_MAX = 3200;
    localparam int EW = EQD_MAX / 32;
    localparam int RESP = 24;
    localparam int SPREAD = 16;
    localparam int ONUS = 2;
    int b = prof_overhead(sh_prof[0]) + 8;
    int len = EW + RESP + b;
    longint unsigned ranging_windows;

    start_up();
    frame_end_scanned = tb_frame;
    frame_end_grants = '{0, 0};
    frame_end_other = 0;
    note($sformatf("ranging window of %0d words, QW_ALLOW %0d, unmoved grant at words %0d to %0d", len,
                   RESP + b, 100000 - (RESP + b) + EW, 100000 - (RESP + b) + EW + b - 1));
    two_onu_ranging(EQD_MAX, ONUS);

    // REFUSAL
    window_config(EQD_MAX, RESP, RESP + b - 1, SPREAD, 2);
    commit_start();
    commit_finish(1'b0, RSN_RANGE_FIT, 0);
    if (sb.model.refuse_reason != RSN_RANGE_FIT || sb.model.refuse_index != 0)
      fail($sformatf("model refuses with reason %0d index %0d, expected %0d index 0",
                     sb.model.refuse_reason, sb.model.refuse_index, RSN_RANGE_FIT));

    // RANGING
    window_config(EQD_MAX, RESP, RESP + b, SPREAD, 2);
    commit_ok();
    for (int f = 0; f < 24 && !(sb.model.onu_state[0] == OST_SERVICE && sb.model.onu_state[1] == OST_SERVICE); f++)
      frame_end_wait(1);
    for (int o = 0; o < ONUS; o++) wait_onu_state(o, OST_SERVICE, 0, "in service");
    frame_end_wait(3);
    ranging_windows = sb.model.n_windows;
    note($sformatf("%0d ranging grants at word 0, %0d windows in the model", frame_end_grants[0],
                   ranging_windows));
    if (frame_end_grants[0] != ONUS || ranging_windows != ONUS)
      fail($sformatf("%0d ranging grants at word 0 and %0d windows in the model, expected %0d",
                     frame_end_grants[0], ranging_windows, ONUS));
    for (int o = 0; o < ONUS; o++) begin
      if (sb.model.onu_eqd[o] != pop.eqd_req[o])
        fail($sformatf("ONU %0d EqD %0d, required %0d", o, sb.model.onu_eqd[o], pop.eqd_req[o]));
      onu_ctx_expect(o);
    end
    flag_expect(FL_RANGED, 1'b1, "RANGED");
    flag_expect(FL_RANGE_FAIL, 1'b0, "RANGE_FAIL");

    // DISCOVERY
    // The discovery window is SPREAD words longer, so QW_ALLOW grows by as much.
    window_config(EQD_MAX, RESP, RESP + b + SPREAD, SPREAD, 2);
    commit_ok();
    frame_end_scan();
    reg_write(REG_RANGE_CMD, 32'h1);
    frame_end_wait(6);
    note($sformatf("%0d discovery grants at word 0, %0d windows in the model", frame_end_grants[1],
                   sb.model.n_windows - ranging_windows));
    if (frame_end_grants[1] != 1 || sb.model.n_windows != ranging_windows + 1)
      fail($sformatf("%0d discovery grants at word 0 and %0d windows in the model, expected 1 and 1",
                     frame_end_grants[1], sb.model.n_windows - ranging_windows));
    if (frame_end_other != 0) fail($sformatf("%0d window grants not at word 0", frame_end_other));

    if (sb.model.n_unmatched != 0) fail($sformatf("%0d unmatched delimiters", sb.model.n_unmatched));
    for (int o = 0; o < ONUS; o++) onu_ctx_expect(o);
    monitor_counters_expect();
    brx.print_summary();
  endtask
