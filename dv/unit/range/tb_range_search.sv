// Candidate search of pk_range_win against the lowest waiting ONU, at any ONU count.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_range_search;

  localparam int NONU = `PK_NUM_ONU;
  localparam int TRIALS = 3000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst = 1'b1;
  logic                   tb_cutoff = 1'b0;
  logic                   tb_slip = 1'b0;
  logic [       NONU-1:0] wait_vec = '0;
  logic                   qw_valid;
  logic [ `PK_WORD_W-1:0] qw_start;
  logic [`PK_GRANT_W-1:0] qw_words;
  logic                   qw_last;
  logic [  `PK_QWI_W-1:0] qw_info;
  logic                   res_valid;
  logic                   res_ok;
  logic [  `PK_ONU_W-1:0] res_onu;
  logic [  `PK_EQD_W-1:0] res_eqd;
  logic                   ev_disc_ovf;
  logic [           21:0] disc_log_data;
  logic                   disc_log_valid;
  logic [            5:0] disc_log_level;

  pk_range_win dut (
      .clk            (clk),
      .rst            (rst),
      .tb_frame       ('0),
      .tb_cutoff      (tb_cutoff),
      .tb_slip        (tb_slip),
      .tb_l0_tag      ('0),
      .tb_l0_word     ('0),
      .cfg_eqd_max    (22'd1600000),
      .cfg_resp_time  (16'd20),
      .cfg_qw_allow   (17'd60000),
      .cfg_disc_period(16'd0),
      .cfg_disc_spread(17'd0),
      .cfg_range_retry(4'd3),
      .cfg_guard      (8'd8),
      .cfg_preamble   (8'd8),
      .cfg_delim      (8'd4),
      .disc_now       (1'b0),
      .cfg_swap       (1'b0),
      .cfg_onu_changed('0),
      .wait_vec       (wait_vec),
      .done_valid     (1'b0),
      .done_tag       ('0),
      .done_aborted   (1'b0),
      .meas_valid     (1'b0),
      .meas_word      ('0),
      .meas_bit       ('0),
      .qw_valid       (qw_valid),
      .qw_ready       (1'b1),
      .qw_start       (qw_start),
      .qw_words       (qw_words),
      .qw_last        (qw_last),
      .qw_info        (qw_info),
      .res_valid      (res_valid),
      .res_ready      (1'b1),
      .res_ok         (res_ok),
      .res_onu        (res_onu),
      .res_eqd        (res_eqd),
      .ev_disc_ovf    (ev_disc_ovf),
      .disc_log_data  (disc_log_data),
      .disc_log_valid (disc_log_valid),
      .disc_log_level (disc_log_level),
      .disc_log_pop   (1'b0)
  );

  // MODEL
  int errors = 0;
  int wrapped = 0;
  int taken = 0;
  int high_group = 0;

  task automatic error(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, text);
  endtask

  function automatic int lowest(input logic [NONU-1:0] v, input int from);
    for (int k = from; k < NONU; k++) if (v[k]) return k;
    return -1;
  endfunction

  // STIMULUS
  // One to four waiting ONUs per cutoff. The window each cutoff takes is
  // cancelled by a slip, so the start pointer follows the ONUs picked.
  function automatic logic [NONU-1:0] waiting();
    logic [NONU-1:0] v = '0;
    int count = $urandom_range(1, 4);
    for (int k = 0; k < count; k++) v[$urandom_range(0, NONU - 1)] = 1'b1;
    return v;
  endfunction

  int unsigned seed;
  string name;
  logic [NONU-1:0] v;
  logic [`PK_ONU_W-1:0] start;
  int hi;
  int all;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "range_search";
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      v = waiting();
      start = dut.last_onu_reg + 1'b1;
      tb_cutoff = 1'b1;
      wait_vec = v;
      @(negedge clk);
      tb_cutoff = 1'b0;
      repeat (2) @(negedge clk);

      hi  = (int'(start) < NONU) ? lowest(v, int'(start)) : -1;
      all = lowest(v, 0);
      if (dut.found_hi_reg != (hi >= 0) || (hi >= 0 && int'(dut.onu_hi_reg) != hi))
        error($sformatf("from %0d: picked %0d (found %0b), expected %0d", start, dut.onu_hi_reg,
                        dut.found_hi_reg, hi));
      if (!dut.found_all_reg || int'(dut.onu_all_reg) != all)
        error($sformatf("over all: picked %0d (found %0b), expected %0d", dut.onu_all_reg,
                        dut.found_all_reg, all));
      if (hi < 0) wrapped++;
      if (all >= NONU / 16) high_group++;

      @(negedge clk);
      if (dut.out_reg) taken++;
      tb_slip = 1'b1;
      @(negedge clk);
      tb_slip = 1'b0;
      repeat (2) @(negedge clk);
    end

    if (wrapped < TRIALS / 50) error($sformatf("only %0d searches wrapped", wrapped));
    if (high_group < TRIALS / 2) error($sformatf("only %0d picks past the first group", high_group));
    if (taken < TRIALS / 2) error($sformatf("only %0d windows taken", taken));
    $display("ONUs %0d, searches %0d, wrapped %0d, past the first group %0d, windows %0d", NONU,
             TRIALS, wrapped, high_group, taken);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  end

endmodule
