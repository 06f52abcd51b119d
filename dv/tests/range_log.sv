  // A discovery window answered by more ONUs than the log holds, then a second one that fits.
  task automatic test_range_log();
    localparam int ONUS = 40;
    localparam int DEPTH = 32;
    localparam int FEW = 12;
    localparam int SPREAD = 1500;
    int eqd_max;
    int lost;
    longint limit;
    bit [31:0] value;
    bit [31:0] want;

    start_up();
    eqd_max = 32 * sh_teq;
    window_config(eqd_max, 40, 12000, SPREAD, 3);
    discovery_answers(ONUS, eqd_max);
    pop.meas_on = 1'b1;
    commit_ok();
    reg_write(REG_IRQ_EN, 32'h1 << FL_DISC_OVF);
    wait_cycles(40);
    if (irq !== 1'b0) fail("irq high before any discovery");
    flag_expect(FL_DISC_OVF, 1'b0, "DISC_OVF");

    // first window, the log fills and the rest are lost
    reg_write(REG_RANGE_CMD, 32'h1);
    limit = cycle + 8 * 66667;
    while (sb.model.disc_log_word.size() < DEPTH && cycle < limit) @(posedge clk);
    if (sb.model.disc_log_word.size() < DEPTH) abort_test("discovery log never filled in the model");
    reg_expect_soon(REG_DISC_LOG_LEVEL, DEPTH, 32'h3F, "DISC_LOG_LEVEL when full");
    while (sb.model.n_disc_ovf == 0 && cycle < limit) @(posedge clk);
    if (sb.model.n_disc_ovf == 0) abort_test("no overflow in the model");
    reg_expect_soon(REG_FLAGS, 32'h1 << FL_DISC_OVF, 32'h1 << FL_DISC_OVF, "FLAGS.DISC_OVF");
    wait_cycles(8 + 12);
    if (irq !== 1'b1) fail("irq low with DISC_OVF set and enabled");
    while (sb.model.win_out && cycle < limit) @(posedge clk);
    wait_cycles(200);
    if (sb.model.n_windows != 1) fail($sformatf("%0d windows after DISC_NOW, expected 1", sb.model.n_windows));

    lost = ONUS - DEPTH;
    note($sformatf("discovery: %0d answers, %0d logged and %0d lost by the model", pop.disc_answers_sent,
                   sb.model.disc_log_word.size(), sb.model.n_disc_ovf));
    if (pop.disc_answers_sent != ONUS)
      fail($sformatf("%0d discovery answers sent, expected %0d", pop.disc_answers_sent, ONUS));
    if (sb.model.disc_log_word.size() != DEPTH || sb.model.n_disc_ovf != lost)
      fail($sformatf("model logged %0d and lost %0d, expected %0d and %0d", sb.model.disc_log_word.size(),
                     sb.model.n_disc_ovf, DEPTH, lost));
    reg_count_expect(REG_CNT_DISC_OVF, lost, "DISC_OVF");
    reg_expect(REG_DISC_LOG_LEVEL, DEPTH, 32'h3F, "DISC_LOG_LEVEL after the window");

    // read-out, the level falls with every read
    for (int i = 0; i < DEPTH; i++) begin
      if (i == DEPTH / 2) reg_expect(REG_DISC_LOG_LEVEL, DEPTH / 2, 32'h3F, "DISC_LOG_LEVEL halfway");
      want = sb.model.ref_disc_log_read();
      reg_read(REG_DISC_LOG, value);
      if (value != want) fail($sformatf("DISC_LOG entry %0d reads 0x%08h, expected 0x%08h", i, value, want));
    end
    reg_expect(REG_DISC_LOG_LEVEL, 0, 32'h3F, "DISC_LOG_LEVEL after the read-out");
    reg_expect(REG_DISC_LOG, 32'h0, 32'hFFFF_FFFF, "DISC_LOG when empty");
    reg_expect(REG_DISC_LOG_LEVEL, 0, 32'h3F, "DISC_LOG_LEVEL after a read of the empty log");

    // sticky flag and counter, cleared by firmware
    flag_expect(FL_DISC_OVF, 1'b1, "DISC_OVF after the read-out");
    reg_count_expect(REG_CNT_DISC_OVF, lost, "DISC_OVF after the read-out");
    reg_write(REG_FLAGS, 32'h1 << FL_DISC_OVF);
    flag_expect(FL_DISC_OVF, 1'b0, "DISC_OVF after its clear");
    wait_cycles(8 + 12);
    if (irq !== 1'b0) fail("irq high after DISC_OVF was cleared");
    reg_write(REG_CNT_DISC_OVF, 32'h0);
    reg_count_expect(REG_CNT_DISC_OVF, 0, "DISC_OVF after its clear");

    // second window with fewer answers than the depth
    for (int o = FEW; o < ONUS; o++) pop.disc_answer[o] = 1'b0;
    reg_write(REG_RANGE_CMD, 32'h1);
    limit = cycle + 8 * 66667;
    while (sb.model.n_windows < 2 && cycle < limit) @(posedge clk);
    while (sb.model.win_out && cycle < limit) @(posedge clk);
    wait_cycles(200);
    if (sb.model.n_windows != 2) fail($sformatf("%0d windows after the second DISC_NOW, expected 2", sb.model.n_windows));
    if (sb.model.disc_log_word.size() != FEW || sb.model.n_disc_ovf != lost)
      fail($sformatf("model logged %0d and lost %0d in all, expected %0d and %0d", sb.model.disc_log_word.size(),
                     sb.model.n_disc_ovf, FEW, lost));
    reg_expect(REG_DISC_LOG_LEVEL, FEW, 32'h3F, "DISC_LOG_LEVEL after the second window");
    reg_count_expect(REG_CNT_DISC_OVF, 0, "DISC_OVF after the second window");
    flag_expect(FL_DISC_OVF, 1'b0, "DISC_OVF after the second window");
    if (irq !== 1'b0) fail("irq high after the second window");
    disc_log_expect(FEW, "of the second window");

    reg_count_expect(REG_CNT_RANGE_FAIL, sb.model.n_range_fail, "RANGE_FAIL");
    reg_count_expect(REG_CNT_MON_UNMATCHED, sb.model.n_unmatched, "MON_UNMATCHED");
    reg_count_expect(REG_CNT_MON_MISSING, sb.model.n_missing, "MON_MISSING");
    reg_count_expect(REG_CNT_MON_SUSPEND, sb.model.n_suspend, "MON_SUSPEND");
    brx.print_summary();
    for (int k = 0; k < 3; k++)
      if (brx.strobes_exact[k] != brx.strobes_seen[k] || brx.strobes_seen[k] != 2)
        fail($sformatf("%s strobes: %0d seen, %0d exact, expected 2 windows", brx.kind_name[k], brx.strobes_seen[k],
                       brx.strobes_exact[k]));
  endtask
