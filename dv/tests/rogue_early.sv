  // Honest ONUs at the edges of the drift window on a profile whose reset strobe leads the
  // delimiter by the preamble alone (RESET_LEAD = PREAMBLE). ONU 0 arrives DRIFT_WINDOW bits
  // early, so its preamble starts before R, and ONU 1 the same late. A DRIFT_WINDOW of 200 bits
  // puts the first lit word 6.25 words early, which the margin of ceil(200 / 32) = 7 words must
  // cover exactly. No word may count as rogue.
  task automatic test_rogue_early();
    localparam int ONUS = 4;
    localparam int WINDOW = 200;
    localparam int FRAMES = 8;
    int ready;
    longint lit_before;

    start_up();
    reg_write(REG_DRIFT_WINDOW, WINDOW);
    // a threshold above the window, so the early ONU is never corrected back on time
    reg_write(REG_DRIFT_THRESH, {12'd0, 4'd4, 16'(2 * WINDOW)});
    reg_write(REG_MISS_LIMIT, 1);
    for (int p = 0; p < 4; p++) profile_write(p, prof_make(32, 64, 32, 64, 8, 40));
    pop.drift_bits[0] = -WINDOW;
    pop.drift_bits[1] = WINDOW;
    monitor_population(ONUS, ready);
    wait_frame(ready);
    lit_before = brx.energy_words;
    wait_frame(ready + FRAMES);

    if (brx.energy_words == lit_before) fail("no energy in the measured frames");
    if (sb.model.last_err[0] != -WINDOW || sb.model.last_err[1] != WINDOW)
      fail($sformatf("ONUs 0 and 1 arrive %0d and %0d bits off, expected %0d and %0d", sb.model.last_err[0],
                     sb.model.last_err[1], -WINDOW, WINDOW));
    if (sb.model.n_rogue != 0) fail($sformatf("model counts %0d rogue words", sb.model.n_rogue));
    note($sformatf("%0d lit words over %0d frames, ONU 0 at %0d bits, ONU 1 at %0d bits",
                   brx.energy_words - lit_before, FRAMES, sb.model.last_err[0], sb.model.last_err[1]));
    reg_count_expect(REG_CNT_ROGUE_TOTAL, 0, "ROGUE_TOTAL");
    flag_expect(FL_ROGUE, 1'b0, "ROGUE");
    flag_expect(FL_SUSPEND, 1'b0, "SUSPEND");
    monitor_counters_expect();
    for (int o = 0; o < ONUS; o++) onu_ctx_expect(o);
    brx.print_summary();
  endtask
