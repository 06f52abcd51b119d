  // An AXI-only reset right behind a write to a register whose read has a side effect,
  // swept over the phase of aclk against clk. The write must not come out as a read.
  localparam int CUT_PASSES = 150;
  localparam int CUT_STEP = 25;  // ps of aclk shift per pass
  localparam int CUT_BINS = 15;
  localparam int CUT_LOGGED = 8;
  localparam int CUT_PERIOD = CLK_HALF_LO + CLK_HALF_HI;  // ps

  int cut_passes;
  int cut_window;
  int cut_late;
  int cut_failed;
  int cut_bins[2][CUT_BINS];

  function automatic void cut_clear();
    cut_passes = 0;
    cut_window = 0;
    cut_late = 0;
    cut_failed = 0;
    for (int d = 0; d < 2; d++) for (int b = 0; b < CUT_BINS; b++) cut_bins[d][b] = 0;
  endfunction

  // Takes s_axil_aresetn low after edge e1, the data handshake or the edge after it, so it is
  // low at e2. With e1 after the handshake the request rises at e1 and the clk side takes the
  // payload on the third clk edge after it, which the phase sweep puts on both sides of e2.
  // With e1 at the handshake the reset meets the edge that would raise the request, so the
  // write must not be applied at all. The write starts on an aclk edge in one of the three
  // 625 ps thirds of the clk period, so that with the shift of every pass the passes of one
  // delay meet each 25 ps step of the phase once.
  task automatic write_cut(bit [11:0] addr, bit [31:0] data, int pass);
    int delay = pass % 2;
    int third = (pass / 2) % 3;
    bit [1:0] resp;
    bit ok;
    longint edge_time;
    int sample;
    int bin;

    do @(posedge aclk); while ((($time - CLK_HALF_LO) % CUT_PERIOD) / (CUT_PERIOD / 3) != third);

    fork
      axil.write(addr, data, 4'hF, resp, ok);
      begin
        @(axil.data_accepted);
        repeat (delay) @(posedge aclk);
        edge_time = $time;
        aresetn <= 1'b0;
        @(posedge clk);
        sample = int'($time - edge_time) + 2 * CUT_PERIOD;
      end
    join
    repeat (3) @(posedge aclk);
    aresetn <= 1'b1;

    // sample point after e1, a take only when the request rose at e1
    cut_passes++;
    if (delay == 1 && sample > 2 * CUT_PERIOD && sample <= 3 * CUT_PERIOD) cut_window++;
    if (delay == 1 && sample > 2 * ACLK_HALF) cut_late++;
    bin = (sample - 2 * CUT_PERIOD - 1) * CUT_BINS / CUT_PERIOD;
    if (bin < 0) bin = 0;
    if (bin >= CUT_BINS) bin = CUT_BINS - 1;
    cut_bins[delay][bin]++;
  endtask

  // Every phase bin must be hit for both delays, otherwise the sweep proved nothing.
  function automatic void cut_report(string what);
    string line;
    note($sformatf("%s: %0d passes, %0d took the payload 3.75 to 5.6 ns after the request at e1, %0d of them after e2, %0d failed",
                   what, cut_passes, cut_window, cut_late, cut_failed));
    for (int d = 0; d < 2; d++) begin
      line = "";
      for (int b = 0; b < CUT_BINS; b++) begin
        line = {line, $sformatf(" %0d", cut_bins[d][b])};
        if (cut_bins[d][b] == 0)
          fail($sformatf("%s: no pass with e1 at handshake + %0d sampled %0d to %0d ps after e1", what, d,
                         2 * CUT_PERIOD + b * CUT_PERIOD / CUT_BINS, 2 * CUT_PERIOD + (b + 1) * CUT_PERIOD / CUT_BINS));
      end
      note($sformatf("%s: e1 at handshake + %0d, passes in 125 ps steps of the sample point from 3.75 ns:%s", what, d,
                     line));
    end
    if (cut_late == 0) fail($sformatf("%s: no pass took the payload after e2", what));
  endfunction

  task automatic time_snapshot(output bit [31:0] word, output bit [31:0] fcycle);
    bit [31:0] frame;
    reg_read(REG_TIME_FRAME, frame);
    reg_read(REG_TIME_WORD, word);
    reg_read(REG_TIME_CYCLE, fcycle);
  endtask

  task automatic snapshot_expect(bit [31:0] word, bit [31:0] fcycle, string what);
    bit [31:0] value;
    reg_read(REG_TIME_CYCLE, value);
    if (value != fcycle) fail($sformatf("%s: TIME_CYCLE reads %0d, snapshot was %0d", what, value, fcycle));
    reg_read(REG_TIME_WORD, value);
    if (value != word) fail($sformatf("%s: TIME_WORD reads %0d, snapshot was %0d", what, value, word));
  endtask

  task automatic test_reset_axi_write();
    bit [31:0] word;
    bit [31:0] fcycle;
    bit [31:0] last_fcycle = 32'hFFFF_FFFF;
    bit [31:0] value;
    int eqd_max;
    int errors;
    longint limit;

    start_up();

    // plain TIME_FRAME write
    time_snapshot(word, fcycle);
    wait_cycles(100);
    reg_write(REG_TIME_FRAME, 32'hFFFF_FFFF);
    snapshot_expect(word, fcycle, "plain TIME_FRAME write");

    // TIME_FRAME writes cut by the reset
    cut_clear();
    for (int pass = 0; pass < CUT_PASSES; pass++) begin
      aclk_shift = CUT_STEP;
      time_snapshot(word, fcycle);
      if (fcycle == last_fcycle) fail($sformatf("pass %0d: TIME_CYCLE snapshot did not move", pass));
      last_fcycle = fcycle;
      wait_cycles(100);
      errors = err_count;
      write_cut(REG_TIME_FRAME, 32'hFFFF_FFFF, pass);
      snapshot_expect(word, fcycle, $sformatf("pass %0d, e1 at handshake + %0d, TIME_FRAME write", pass, pass % 2));
      if (err_count != errors) cut_failed++;
    end
    cut_report("TIME_FRAME");

    // discovery log with a few entries
    eqd_max = 32 * sh_teq;
    window_config(eqd_max, 40, 12000, 1500, 3);
    discovery_answers(CUT_LOGGED, eqd_max);
    pop.meas_on = 1'b1;
    commit_ok();
    reg_write(REG_RANGE_CMD, 32'h1);
    limit = cycle + 8 * 66667;
    while (sb.model.n_windows < 1 && cycle < limit) @(posedge clk);
    while (sb.model.win_out && cycle < limit) @(posedge clk);
    wait_cycles(200);
    if (sb.model.disc_log_word.size() != CUT_LOGGED)
      abort_test($sformatf("model logged %0d discovery answers, expected %0d", sb.model.disc_log_word.size(),
                           CUT_LOGGED));
    reg_expect(REG_DISC_LOG_LEVEL, CUT_LOGGED, 32'h3F, "DISC_LOG_LEVEL after the window");

    // plain DISC_LOG write
    reg_write(REG_DISC_LOG, 32'h0);
    reg_expect(REG_DISC_LOG_LEVEL, CUT_LOGGED, 32'h3F, "DISC_LOG_LEVEL after a plain DISC_LOG write");

    // DISC_LOG writes cut by the reset
    cut_clear();
    for (int pass = 0; pass < CUT_PASSES; pass++) begin
      bit [31:0] level;
      aclk_shift = CUT_STEP;
      reg_read(REG_DISC_LOG_LEVEL, level);
      wait_cycles(20);
      write_cut(REG_DISC_LOG, 32'h0, pass);
      reg_read(REG_DISC_LOG_LEVEL, value);
      if (value[5:0] != level[5:0]) begin
        cut_failed++;
        fail($sformatf("pass %0d, e1 at handshake + %0d: DISC_LOG write took DISC_LOG_LEVEL from %0d to %0d", pass,
                       pass % 2, level[5:0], value[5:0]));
      end
    end
    cut_report("DISC_LOG");

    // no entry lost
    disc_log_expect(CUT_LOGGED, "after the cut writes");
  endtask
