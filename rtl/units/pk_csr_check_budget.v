// Timeline, ranging window, admission and record rules of the commit check.
`include "pk_defs.vh"

module pk_csr_check_budget (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  start,
    input  wire [           2:0] time_step,       // one-hot, the three timeline cycles
    input  wire [           4:0] sum_step,        // one-hot, the five sum cycles
    input  wire [`PK_FCYC_W-1:0] cutoff,
    input  wire [`PK_FCYC_W-1:0] deadline,
    input  wire [`PK_WORD_W-1:0] t_eq,
    input  wire [          15:0] tx_latency,
    input  wire [`PK_WORD_W-1:0] qw_allow,
    input  wire [ `PK_EQD_W-1:0] eqd_max,
    input  wire [          15:0] resp_time,
    input  wire [           7:0] poll_limit,
    input  wire [          15:0] poll_words,
    input  wire [           9:0] ranging_ovh,     // overhead of profile 0
    input  wire [           9:0] ovh_max,
    input  wire                  ranging_seen,
    input  wire [           5:0] pin_count,
    input  wire [          31:0] acc_pin,
    input  wire [          31:0] acc_rate,
    input  wire [          31:0] acc_ovh,
    input  wire [          10:0] rec_count,
    output wire                  sum_loops_done,
    output wire                  tl_fail,
    output wire                  rf_fail,
    output wire                  adm_fail,
    output wire                  rec_fail,
    output wire [          17:0] abort_lead
);

  localparam [31:0] FRAME_WORDS = `PK_FRAME_WORDS;
  localparam [18:0] FRAME_END = `PK_FRAME_WORDS;
  localparam [16:0] SWAP_HOLD = `PK_SWAP_HOLD;

  // TIMELINE
  reg  [17:0] al_reg;  // T_EQ + TX_LATENCY
  reg  [17:0] span_reg;
  reg         span_neg_reg;
  reg  [18:0] d3_reg;
  reg  [19:0] z_reg;
  reg         tl_fail_reg;

  // The cutoff of the swap frame waits until frame cycle PK_SWAP_HOLD, so the span is measured
  // from there when CUTOFF is lower. Every admitted commit has a swap frame.
  wire [16:0] span_from = (cutoff < SWAP_HOLD) ? SWAP_HOLD : cutoff;
  wire [17:0] span = {1'b0, deadline} - {1'b0, span_from};

  // ABORT_LEAD <= 200,000 - 1.5 x DEADLINE - 1 is tested as 2 x ABORT_LEAD + 3 x DEADLINE <= 399,998.
  // Synthesis shares adders between the steps, and a gate model can pass an
  // unknown through a term that is 0 in the RTL, so every register of the
  // check is cleared before its first load.
  always @(posedge clk) begin
    if (rst || start) begin
      al_reg       <= 18'd0;
      span_reg     <= 18'd0;
      span_neg_reg <= 1'b0;
      d3_reg       <= 19'd0;
      z_reg        <= 20'd0;
      tl_fail_reg  <= 1'b0;
    end else if (time_step[0]) begin
      al_reg       <= {1'b0, t_eq} + {2'b00, tx_latency};
      span_reg     <= span;
      span_neg_reg <= (deadline < span_from);
      d3_reg       <= {2'b00, deadline} + {1'b0, deadline, 1'b0};
    end else if (time_step[1]) begin
      z_reg <= {1'b0, al_reg, 1'b0} + {1'b0, d3_reg};
      tl_fail_reg <= span_neg_reg || (span_reg < 18'd6000) ||
                     (deadline > 17'd64000) || (al_reg < 18'd1280);
    end else if (time_step[2]) begin
      if (z_reg > 20'd399998) tl_fail_reg <= 1'b1;
    end
  end

  // RANGING WINDOW FIT
  // The placement of pk_range for a ranging window of profile 0, from the
  // shadow values. Without it an ONU in MODE 1 would wait for ever.
  reg [17:0] rf_ew_reg;
  reg [10:0] rf_burst_reg;
  reg [19:0] rf_len_reg;
  reg [18:0] rf_ewb_reg;
  reg [18:0] rf_qwe_reg;
  reg rf_fail_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall off the division by 32
  wire [22:0] rf_eqd_round = {1'b0, eqd_max} + 23'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [19:0] rf_qw = {3'd0, qw_allow};
  wire rf_one = (rf_len_reg <= rf_qw);
  wire rf_straddle = ({2'b00, rf_ew_reg} < rf_qw) && (rf_qw < {1'b0, rf_ewb_reg});
  wire        rf_two = (rf_len_reg <= {rf_qw[18:0], 1'b0}) && (rf_len_reg <= {1'b0, FRAME_END}) &&
      !(rf_straddle && (rf_len_reg > {1'b0, rf_qwe_reg}));

  always @(posedge clk) begin
    if (rst || start) begin
      rf_ew_reg    <= 18'd0;
      rf_burst_reg <= 11'd0;
      rf_len_reg   <= 20'd0;
      rf_ewb_reg   <= 19'd0;
      rf_qwe_reg   <= 19'd0;
      rf_fail_reg  <= 1'b0;
    end else if (time_step[0]) begin
      rf_ew_reg    <= rf_eqd_round[22:5];
      rf_burst_reg <= {1'b0, ranging_ovh} + 11'd8;
    end else if (time_step[1]) begin
      rf_len_reg <= {2'b00, rf_ew_reg} + {4'd0, resp_time} + {9'd0, rf_burst_reg};
      rf_ewb_reg <= {1'b0, rf_ew_reg} + {8'd0, rf_burst_reg};
      rf_qwe_reg <= {1'b0, rf_ew_reg} + {2'b00, qw_allow};
    end else if (time_step[2]) begin
      rf_fail_reg <= ranging_seen && !rf_one && !rf_two;
    end
  end

  // ADMISSION AND RECORDS
  reg [31:0] acc_split_reg;
  reg [31:0] acc_poll_reg;
  reg [ 6:0] split_left_reg;
  reg [ 7:0] poll_left_reg;
  reg [16:0] ovh_poll_reg;
  reg [31:0] sum_a_reg;
  reg [31:0] sum_b_reg;
  reg [31:0] sum_c_reg;
  reg [11:0] rec_sum_reg;
  reg        adm_fail_reg;
  reg        rec_fail_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      acc_split_reg  <= 32'd0;
      acc_poll_reg   <= 32'd0;
      split_left_reg <= 7'd0;
      poll_left_reg  <= 8'd0;
      ovh_poll_reg   <= 17'd0;
      sum_a_reg      <= 32'd0;
      sum_b_reg      <= 32'd0;
      sum_c_reg      <= 32'd0;
      rec_sum_reg    <= 12'd0;
      adm_fail_reg   <= 1'b0;
      rec_fail_reg   <= 1'b0;
    end else if (time_step[2]) begin
      split_left_reg <= {1'b0, pin_count} + 7'd1;
      poll_left_reg  <= poll_limit;
      ovh_poll_reg   <= {1'b0, poll_words} + {7'd0, ovh_max};
    end else if (sum_step[0]) begin
      if (split_left_reg != 7'd0) begin
        acc_split_reg  <= acc_split_reg + {22'd0, ovh_max};
        split_left_reg <= split_left_reg - 1'b1;
      end
      if (poll_left_reg != 8'd0) begin
        acc_poll_reg  <= acc_poll_reg + {15'd0, ovh_poll_reg};
        poll_left_reg <= poll_left_reg - 1'b1;
      end
    end else if (sum_step[1]) begin
      sum_a_reg   <= acc_rate + acc_ovh;
      sum_b_reg   <= acc_pin + acc_split_reg;
      sum_c_reg   <= acc_poll_reg + {15'd0, qw_allow};
      rec_sum_reg <= {1'b0, rec_count} + {5'd0, pin_count, 1'b1};
    end else if (sum_step[2]) begin
      sum_a_reg   <= sum_a_reg + sum_b_reg;
      rec_sum_reg <= rec_sum_reg + {4'd0, poll_limit};
    end else if (sum_step[3]) begin
      sum_a_reg <= sum_a_reg + sum_c_reg;
      rec_fail_reg <= (rec_sum_reg > 12'd512);
    end else if (sum_step[4]) begin
      adm_fail_reg <= (sum_a_reg > FRAME_WORDS);
    end
  end

  // RESULTS
  assign sum_loops_done = (split_left_reg == 7'd0) && (poll_left_reg == 8'd0);
  assign tl_fail        = tl_fail_reg;
  assign rf_fail        = rf_fail_reg;
  assign adm_fail       = adm_fail_reg;
  assign rec_fail       = rec_fail_reg;
  assign abort_lead     = al_reg;

endmodule
