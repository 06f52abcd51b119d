  // Reports back to back from the cutoff on fill the FIFO while the run is busy. TREADY must
  // fall only once 512 reports wait, and every report must count.
  task automatic test_report_full();
    localparam int ONUS = 32;
    localparam int BURST = 1500;
    int ready;
    int n;
    longint accepted_before;
    longint first_low = -1;
    longint taken_at_low = 0;
    bit [31:0] value;

    start_up();
    population(ONUS, 16, 0, 8, 1'b0, ready);
    wait_frame(ready + 2);
    pop.reports_on = 1'b0;
    wait_frame(tb_frame + 2);
    counters_clear();

    n = tb_frame + 1;
    wait_frame_cycle(n, cutoff_now() - 500);
    rpt.gap_percent = 0;
    accepted_before = rpt.sent;
    wait_frame_cycle(n, cutoff_now() - 2);
    for (int i = 0; i < BURST; i++) rpt.push(pop.report_beat(i % (ONUS * 16), (i % (ONUS * 16)) / 16, n, 0));
    while (rpt.level > 0 || s_rpt_tvalid) begin
      @(posedge clk);
      if (first_low < 0 && s_rpt_tvalid && !s_rpt_tready) begin
        first_low = cycle;
        taken_at_low = rpt.sent - accepted_before;
      end
      if (cycle > frame_start(n + 1)) break;
    end
    wait_cycles(3000);
    rpt.gap_percent = 30;

    if (first_low < 0) fail("TREADY never fell with 1,500 reports from the cutoff on");
    else begin
      note($sformatf("TREADY first low %0d cycles after the cutoff, %0d reports taken", first_low - frame_cycle_abs(n, cutoff_now()),
                     taken_at_low));
      if (taken_at_low < 512) fail($sformatf("TREADY fell after %0d reports, the FIFO holds 512", taken_at_low));
    end
    if (rpt.sent - accepted_before != BURST) fail($sformatf("%0d of %0d reports taken", rpt.sent - accepted_before, BURST));
    counter_read(CNT_RPT_ACCEPTED, value);
    if (value != BURST) fail($sformatf("RPT_ACCEPTED %0d, sent %0d valid reports", value, BURST));
    reg_read(REG_FLAGS, value);
    if (value[FL_RPT_DROP]) fail("RPT_DROP set with valid reports only");
  endtask
